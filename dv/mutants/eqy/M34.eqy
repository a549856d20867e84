# M34 runs the quad loop of the masked count once more, for q = QUADS. That pass writes
# quad_count[4] and reads group_count_q[16] to [19] and quad_count[4], all past the array
# ends. A write past the end of an array is ignored in SystemVerilog, and those reads feed
# only that write, so the mutant is equivalent by the language rules. No other line reads
# quad_count[4] (the sum takes a loop index below QUADS). read_slang drops the write past
# the end as the language does, so the gate copy needs no edit.
#
# The proof reads the unit at 8 channels, the smallest legal size. The quad loop and its
# bounds come from MAX_CHANNELS alone, so the size does not change the mutated logic. The
# lanes and the adder trees are black boxes on both sides, so their inputs are compared as
# outputs and their outputs are free.

[gold]
read_slang -D SYNTHESIS -I rtl -G NUM_CHANNELS=8 rtl/lbf_pkg.sv rtl/lbf_interp_coef_pkg.sv rtl/lbf_tick_copy.sv rtl/lbf_tick_fanout.sv rtl/lbf_bfsum_lane.sv rtl/lbf_bfsum_tree.sv rtl/lbf_bfsum.sv --blackboxed-module lbf_bfsum_lane --blackboxed-module lbf_bfsum_tree --top lbf_bfsum
prep -top lbf_bfsum
memory_map
flatten

[gate]
read_slang -D SYNTHESIS -I rtl -G NUM_CHANNELS=8 rtl/lbf_pkg.sv rtl/lbf_interp_coef_pkg.sv rtl/lbf_tick_copy.sv rtl/lbf_tick_fanout.sv rtl/lbf_bfsum_lane.sv rtl/lbf_bfsum_tree.sv build/mutants/eqy/M34/lbf_bfsum.sv --blackboxed-module lbf_bfsum_lane --blackboxed-module lbf_bfsum_tree --top lbf_bfsum
prep -top lbf_bfsum
memory_map
flatten

[strategy sat]
use sat
depth 1
