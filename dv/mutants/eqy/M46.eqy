# M46 clamps the beam sum from rounded <= SUM_MIN on instead of rounded < SUM_MIN. At
# rounded == SUM_MIN both give the same word, so the proof shows the mutated tree equal
# to the original at every register and output.
#
# The proof reads the tree alone at its default size of 128 inputs. The arrays are mapped
# to registers with memory_map alone, as for M19. The zero-padded leaves are plain wires
# from the inputs and are left unmatched, which saves a partition per leaf bit.

[gold]
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv rtl/lbf_bfsum_tree.sv --top lbf_bfsum_tree
prep -top lbf_bfsum_tree
memory_map
flatten

[gate]
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv build/mutants/eqy/M46/lbf_bfsum_tree.sv --top lbf_bfsum_tree
prep -top lbf_bfsum_tree
memory_map
flatten

[match *]
gold-nomatch leaf*
gate-nomatch leaf*

[strategy sat]
use sat
depth 1
