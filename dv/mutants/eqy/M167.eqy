# M167 runs the product loop of the partition FIR once more, for p = MAX_PARTITIONS. That
# pass reads element 4 of hr_q, both_q, hsum_q, im_q, hdiff_q and re_q and writes element 4
# of m1_q, m2_q and m3_q, all past the array ends. A write past the end of an array is
# ignored in SystemVerilog, and the reads feed only those writes, so the mutant is
# equivalent by the language rules. The index is a constant once the loop is unrolled, and
# read_slang drops the write as the language says, so the copy needs no edit here.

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
