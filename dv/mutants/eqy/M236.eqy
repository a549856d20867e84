# M236 saturates the output word from shifted <= -32768 on instead of shifted < -32768. At
# shifted == -32768 both give -16'sh8000, because the low 16 bits of -32768 are that word,
# and the saturation flag is computed on its own line, so the proof shows the mutated unit
# equal to the original at every register and output.
#
# The mixer and the halfband stages are black boxes on both sides, so their inputs are
# compared as outputs and their outputs are free.

[gold]
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv rtl/lbf_ddc_table_pkg.sv rtl/lbf_ddc_nco.sv rtl/lbf_ddc_mix.sv rtl/lbf_sram_2p.sv rtl/lbf_ddc_halfband.sv rtl/lbf_ddc.sv --blackboxed-module lbf_ddc_mix --blackboxed-module lbf_ddc_halfband --top lbf_ddc
prep -top lbf_ddc
memory_map
flatten

[gate]
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv rtl/lbf_ddc_table_pkg.sv rtl/lbf_ddc_nco.sv rtl/lbf_ddc_mix.sv rtl/lbf_sram_2p.sv rtl/lbf_ddc_halfband.sv build/mutants/eqy/M236/lbf_ddc.sv --blackboxed-module lbf_ddc_mix --blackboxed-module lbf_ddc_halfband --top lbf_ddc
prep -top lbf_ddc
memory_map
flatten

[strategy sat]
use sat
depth 1
