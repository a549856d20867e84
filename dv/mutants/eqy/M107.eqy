# M107 was drawn on the shift loop of the delay line with reset, which carried the block
# starts of the FFT stages. That line is gone (the stages count the start through the
# shuffle), and the one shift loop left, in the plain line, now does its job, so M107 sits
# on the same line as M106 with the same fault. The pass for i = DEPTH writes line_q[DEPTH],
# past the end of the array, which the language ignores, so the mutant is equivalent. Yosys
# maps that write onto line_q[0], so the gate copy guards the loop body with the array
# bound, as in M106.
#! gate for (int i = 1; i <= DEPTH; i++) begin => for (int i = 1; i <= DEPTH; i++) if (i < DEPTH) begin
#
# The proof reads the size harness of M106, M106_sizes.sv, with the lines of depth 1 to 8.

[gold]
read_slang --keep-hierarchy -D SYNTHESIS -I rtl rtl/lbf_fft_delay.sv dv/mutants/eqy/M106_sizes.sv --top lbf_fft_delay_sizes
prep -top lbf_fft_delay_sizes
memory_map
flatten
opt_clean -purge

[gate]
read_slang --keep-hierarchy -D SYNTHESIS -I rtl build/mutants/eqy/M107/lbf_fft_delay.sv dv/mutants/eqy/M106_sizes.sv --top lbf_fft_delay_sizes
prep -top lbf_fft_delay_sizes
memory_map
flatten
opt_clean -purge

[strategy sat]
use sat
depth 1
