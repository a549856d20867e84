# M106 runs the shift loop of the plain delay line once more, for i = DEPTH. That pass
# reads line_q[DEPTH-1], which is in range, and writes line_q[DEPTH], which is past the
# end. A write past the end of an array is ignored in SystemVerilog, and the read feeds
# only that write, so the mutant is equivalent by the language rules. Yosys maps such a
# write onto line_q[0], so the gate copy guards the loop body with the array bound, which
# is what the language rule says.
#! gate for (int i = 1; i <= DEPTH; i++) begin => for (int i = 1; i <= DEPTH; i++) if (i < DEPTH) begin
#
# M106_sizes.sv holds the delay line at every depth that stays a shift register, 1 to 8.
# Deeper lines are kept in a RAM and have no shift loop. The loop does not depend on the
# word width, so the lines are two bits wide. Without the guard the same proof fails on
# line_q[0] at every depth.

[gold]
read_slang --keep-hierarchy -D SYNTHESIS -I rtl rtl/lbf_fft_delay.sv dv/mutants/eqy/M106_sizes.sv --top lbf_fft_delay_sizes
prep -top lbf_fft_delay_sizes
memory_map
flatten
opt_clean -purge

[gate]
read_slang --keep-hierarchy -D SYNTHESIS -I rtl build/mutants/eqy/M106/lbf_fft_delay.sv dv/mutants/eqy/M106_sizes.sv --top lbf_fft_delay_sizes
prep -top lbf_fft_delay_sizes
memory_map
flatten
opt_clean -purge

[strategy sat]
use sat
depth 1
