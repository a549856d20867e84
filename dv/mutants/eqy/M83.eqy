# M83 takes the second position of a pair as the larger one also when both are equal.
# Equal positions give the same value either way, so the proof shows the mutated
# lbf_dg_base equal to the original at every register and output.

[gold]
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv rtl/lbf_delaygen_pkg.sv rtl/lbf_dg_base.sv --top lbf_dg_base
prep -top lbf_dg_base
memory_map
flatten

[gate]
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv rtl/lbf_delaygen_pkg.sv build/mutants/eqy/M83/lbf_dg_base.sv --top lbf_dg_base
prep -top lbf_dg_base
memory_map
flatten

[strategy sat]
use sat
depth 1
