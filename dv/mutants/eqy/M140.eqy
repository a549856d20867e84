# M140 narrows the cast of the one-bit refusal in the header write from COUNT_W + 2 to
# COUNT_W - 2 bits. Both casts zero-extend a single bit into the same count_sum, so the
# proof shows the mutated lbf_packer equal to the original at every register and output.
#
# The FIFO RAM is kept as a black box with the same instance on both sides, because its
# contents play no part in the changed line.

[gold]
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv rtl/lbf_sram_2p.sv rtl/lbf_packer_fifo.sv rtl/lbf_packer.sv --top lbf_packer
prep -top lbf_packer
blackbox lbf_sram_2p*
flatten

[gate]
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv rtl/lbf_sram_2p.sv rtl/lbf_packer_fifo.sv build/mutants/eqy/M140/lbf_packer.sv --top lbf_packer
prep -top lbf_packer
blackbox lbf_sram_2p*
flatten

[strategy sat]
use sat
depth 1
