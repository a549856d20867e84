# M34 runs the quad loop of the masked count once more, for q = MAX_GROUPS / 4. That pass
# reads group_count_q[16] to [19] and writes quad_count[4], all past the array ends. A
# write past the end of an array is ignored in SystemVerilog, and the reads feed only that
# write, so the mutant is equivalent by the language rules. Yosys maps such a write onto
# another element, so the gate copy declares quad_count one element larger. No other line
# reads the extra element (the sum takes a loop index below the original bound), so it
# stands for the ignored write. quad_count is left unmatched, because the larger array
# places its elements at other bits of the flattened net, and its logic falls into the
# partition of the registered sum.
#
# The proof reads the unit at 8 channels, the smallest legal size. The quad loop and its
# bounds come from MAX_CHANNELS alone, so the size does not change the mutated logic. The
# lanes and the adder trees are black boxes on both sides, so their inputs are compared as
# outputs and their outputs are free.
#! gate logic [SAMPLE_COUNT_W-1:0] quad_count[MAX_GROUPS/4]; => logic [SAMPLE_COUNT_W-1:0] quad_count[MAX_GROUPS/4+1];

[gold]
read_slang -D SYNTHESIS -I rtl -G NUM_CHANNELS=8 rtl/lbf_pkg.sv rtl/lbf_interp_coef_pkg.sv rtl/lbf_bfsum_lane.sv rtl/lbf_bfsum_tree.sv rtl/lbf_bfsum.sv --blackboxed-module lbf_bfsum_lane --blackboxed-module lbf_bfsum_tree --top lbf_bfsum
prep -top lbf_bfsum
memory_map
flatten

[gate]
read_slang -D SYNTHESIS -I rtl -G NUM_CHANNELS=8 rtl/lbf_pkg.sv rtl/lbf_interp_coef_pkg.sv rtl/lbf_bfsum_lane.sv rtl/lbf_bfsum_tree.sv build/mutants/eqy/M34/lbf_bfsum.sv --blackboxed-module lbf_bfsum_lane --blackboxed-module lbf_bfsum_tree --top lbf_bfsum
prep -top lbf_bfsum
memory_map
flatten

[match *]
gold-nomatch quad_count*
gate-nomatch quad_count*

[strategy sat]
use sat
depth 1
