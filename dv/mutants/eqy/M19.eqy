# M19 runs the stage 3 product loop of the line initializer once more, for b = 2. That
# pass reads s2_dx_q[2], s2_dz_q[2], s2_sin_q[2] and s2_cos_q[2] and writes element 2 of
# s3_dxx_q, s3_dzz_q, s3_wx_q and s3_wz_q, all past the array ends. A write past the end
# of an array is ignored in SystemVerilog, and the reads feed only those writes, so the
# mutant is equivalent by the language rules. Yosys maps such a write onto another
# element, so the gate copy guards the loop body with the array bound, which is what the
# language rule says. The registers are left at their size, because a larger array places
# its elements at other bits of the flattened registers, which EQY then cannot match.
#
# The proof reads the line initializer at 16 channels, the size of its unit test, which
# does not change the loop.
#! gate s3_dxx_q[b] <= s2_dx_q[b] * s2_dx_q[b]; => if (b < 2) begin s3_dxx_q[b] <= s2_dx_q[b] * s2_dx_q[b];
#! gate s3_wz_q[b]  <= s2_cos_q[b] * s2_dz_q[b]; => s3_wz_q[b]  <= s2_cos_q[b] * s2_dz_q[b]; end

[gold]
read_slang -D SYNTHESIS -I rtl -G NUM_CHANNELS=16 rtl/lbf_pkg.sv rtl/lbf_delaygen_pkg.sv rtl/lbf_dg_isqrt.sv rtl/lbf_dg_init.sv --top lbf_dg_init
prep -top lbf_dg_init
memory_map
flatten

[gate]
read_slang -D SYNTHESIS -I rtl -G NUM_CHANNELS=16 rtl/lbf_pkg.sv rtl/lbf_delaygen_pkg.sv rtl/lbf_dg_isqrt.sv build/mutants/eqy/M19/lbf_dg_init.sv --top lbf_dg_init
prep -top lbf_dg_init
memory_map
flatten

[strategy sat]
use sat
depth 1
