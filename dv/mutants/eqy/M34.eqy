# M34 runs the quad count loop once more, to q = MAX_GROUPS / 4. That pass writes
# quad_count past its end, which is dropped, so the proof shows the mutated lbf_bfsum
# equal to the original at every register and output.
#
# The proof reads lbf_bfsum at 16 channels, the size of its unit test, with the lanes kept
# as black boxes of the same instances on both sides, because the changed line does not
# reach them. The arrays are mapped to registers with memory_map alone, as for M19.

[gold]
read_slang --keep-hierarchy -D SYNTHESIS -I rtl rtl/lbf_pkg.sv rtl/lbf_interp_coef_pkg.sv rtl/lbf_bfsum_lane.sv rtl/lbf_bfsum_tree.sv rtl/lbf_bfsum.sv --top lbf_bfsum -G NUM_CHANNELS=16
hierarchy -top lbf_bfsum
blackbox lbf_bfsum_lane$*
prep -top lbf_bfsum
memory_map
flatten

[gate]
read_slang --keep-hierarchy -D SYNTHESIS -I rtl rtl/lbf_pkg.sv rtl/lbf_interp_coef_pkg.sv rtl/lbf_bfsum_lane.sv rtl/lbf_bfsum_tree.sv build/mutants/eqy/M34/lbf_bfsum.sv  --top lbf_bfsum -G NUM_CHANNELS=16
hierarchy -top lbf_bfsum
blackbox lbf_bfsum_lane$*
prep -top lbf_bfsum
memory_map
flatten

[strategy sat]
use sat
depth 1
