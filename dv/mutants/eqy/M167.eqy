# M167 runs the input loop of the partition FIR once more, for p = MAX_PARTITIONS. That
# pass reads x_i[4] and coef_i[4] and writes element 4 of six registers, all past the
# array ends. A write past the end of an array is ignored in SystemVerilog, and the reads
# feed only those writes, so the mutant is equivalent by the language rules. The
# variables hr and hi keep the extra pass's value, but they are declared in the loop body
# and read nowhere else. Yosys maps such a write onto another element, so the gate copy
# declares the six registers one element larger. No other line reads element 4.
#! gate logic signed [BOTH_W-1:0] both_q[MAX_PARTITIONS]; => logic signed [BOTH_W-1:0] both_q[MAX_PARTITIONS+1];
#! gate logic signed [CPLX_W-1:0] re_q[MAX_PARTITIONS], im_q[MAX_PARTITIONS]; => logic signed [CPLX_W-1:0] re_q[MAX_PARTITIONS+1], im_q[MAX_PARTITIONS+1];
#! gate logic signed [COEF_W-1:0] hr_q[MAX_PARTITIONS]; => logic signed [COEF_W-1:0] hr_q[MAX_PARTITIONS+1];
#! gate logic signed [HBOTH_W-1:0] hsum_q[MAX_PARTITIONS], hdiff_q[MAX_PARTITIONS]; => logic signed [HBOTH_W-1:0] hsum_q[MAX_PARTITIONS+1], hdiff_q[MAX_PARTITIONS+1];

[gold]
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv rtl/lbf_specfilt_fir.sv --top lbf_specfilt_fir
prep -top lbf_specfilt_fir
memory_map
flatten

[gate]
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv build/mutants/eqy/M167/lbf_specfilt_fir.sv --top lbf_specfilt_fir
prep -top lbf_specfilt_fir
memory_map
flatten

[strategy sat]
use sat
depth 1
