# M166 runs the input loop of the partition FIR once more, for p = MAX_PARTITIONS. That
# pass reads x_i[4] and coef_i[4], past the ends of the packed input arrays, and writes
# element 4 of six registers, past their ends. A write past the end of an array is ignored
# in SystemVerilog, and the reads feed only those writes, so the mutant is equivalent by
# the language rules. The variables hr and hi keep the extra pass's value, but they are
# declared in the loop body and read nowhere else. Yosys maps such a write onto another
# element, so the gate copy guards the loop body with the array bound, which is what the
# language rule says. The registers are left at their size, because a larger array places
# its elements at other bits of the flattened registers, which EQY then cannot match.
#! gate hr = unit_i ? ((p == 0) ? UNIT : '0) : coef_i[p].re; => if (p < MAX_PARTITIONS) begin hr = unit_i ? ((p == 0) ? UNIT : '0) : coef_i[p].re;
#! gate hdiff_q[p] <= HBOTH_W'(hi) - HBOTH_W'(hr); => hdiff_q[p] <= HBOTH_W'(hi) - HBOTH_W'(hr); end
#
# Without the guard the same proof fails on element 0 of the six registers.

[gold]
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv rtl/lbf_specfilt_fir.sv --top lbf_specfilt_fir
prep -top lbf_specfilt_fir
memory_map
flatten

[gate]
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv build/mutants/eqy/M166/lbf_specfilt_fir.sv --top lbf_specfilt_fir
prep -top lbf_specfilt_fir
memory_map
flatten

[strategy sat]
use sat
depth 1
