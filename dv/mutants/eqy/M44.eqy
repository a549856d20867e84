# M44 runs the loop of the first adder levels once more, for i = PARTIALS. That pass
# writes partial[8] and reads leaves 128 to 143 and partial[8], all past the array ends. A
# write past the end of an array is ignored in SystemVerilog, and those reads feed only
# that write, so the mutant is equivalent by the language rules. No other line reads
# partial[8], because the register stage copies partial into partial_q of eight elements.
# read_slang drops the write past the end as the language does, so the gate copy needs no
# edit, and the proof shows the mutated tree equal to the original at every register and
# output.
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
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv build/mutants/eqy/M44/lbf_bfsum_tree.sv --top lbf_bfsum_tree
prep -top lbf_bfsum_tree
memory_map
flatten

[match *]
gold-nomatch leaf*
gate-nomatch leaf*

[strategy sat]
use sat
depth 1
