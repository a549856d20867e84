# M158 runs the partition loop of the stage 3 input once more, for p = MAX_PARTITIONS.
# That pass reads s2_used_q[4] and writes s3_x_q[lane][4], both past the ends of their
# packed arrays, and reads mem_rdata at s2_phase_q - PART_W'(4), which is the in-range
# element s2_phase_q. A write past the end of an array is ignored in SystemVerilog, and the
# reads feed only that write, so the mutant is equivalent by the language rules. The gate
# copy declares s3_x_q one element larger, so that the write cannot land on another
# element, and passes elements 0 to 3 on to the FIR, as the original does.
#
# The RAM wrappers are black boxes on both sides, so their inputs are compared as outputs
# and their read data are free.
#! gate lbf_cplx_t [MAX_PARTITIONS-1:0] s3_x_q[2]; => lbf_cplx_t [MAX_PARTITIONS:0] s3_x_q[2];
#! gate .x_i   (s3_x_q[lane]), => .x_i   (s3_x_q[lane][MAX_PARTITIONS-1:0]),

[gold]
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv rtl/lbf_sram_1p.sv rtl/lbf_specfilt_fir.sv rtl/lbf_specfilt.sv --blackboxed-module lbf_sram_1p --top lbf_specfilt
prep -top lbf_specfilt
memory_map
flatten

[gate]
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv rtl/lbf_sram_1p.sv rtl/lbf_specfilt_fir.sv build/mutants/eqy/M158/lbf_specfilt.sv --blackboxed-module lbf_sram_1p --top lbf_specfilt
prep -top lbf_specfilt
memory_map
flatten

[strategy sat]
use sat
depth 1
