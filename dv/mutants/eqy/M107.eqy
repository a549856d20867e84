# M107 runs the shift loop of the delay line with reset once more, for i = DEPTH. That
# pass reads line_q[DEPTH-1], which is in range, and writes line_q[DEPTH], which is past
# the end. A write past the end of an array is ignored in SystemVerilog, and the read
# feeds only that write, so the mutant is equivalent by the language rules. In this
# process, which also resets the whole array, read_slang drops that write as the language
# says, so the copy needs no edit here, unlike M106 in the plain line.
#
# The proof reads the size harness of M106, M106_sizes.sv, which holds the delay line at
# every depth of the FFT, 1 to 64, plain and with reset. The lines with reset are one bit
# wide, as the block start delays of the FFT stages are. A deliberate test bug that adds
# the wrapped write, line_q[0] <= line_q[DEPTH-1], fails at every depth.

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
