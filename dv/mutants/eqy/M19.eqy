# M19 runs the stage 3 product loop to b = 2. Both arrays have two entries, so the
# extra pass reads and writes past their ends and is dropped. The proof shows the
# mutated lbf_dg_init equals the original at every register and output.

# The arrays are mapped to registers with memory_map alone. The full memory pass merges
# both entries of a gold array into one wide word, which no longer matches the gate by name.

[gold]
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv rtl/lbf_delaygen_pkg.sv rtl/lbf_dg_isqrt.sv rtl/lbf_dg_init.sv --top lbf_dg_init
prep -top lbf_dg_init
memory_map
flatten

[gate]
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv rtl/lbf_delaygen_pkg.sv rtl/lbf_dg_isqrt.sv build/mutants/eqy/M19/lbf_dg_init.sv --top lbf_dg_init
prep -top lbf_dg_init
memory_map
flatten

[strategy sat]
use sat
depth 5
