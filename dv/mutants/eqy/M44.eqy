# M44 runs the first adder level once more, for i = LEAVES / 4. That pass reads leaves 128
# to 131 and writes stage1_q[32], both past the array ends. A write past the end of an
# array is ignored in SystemVerilog, and the reads feed only that write, so the mutant is
# equivalent by the language rules. Yosys maps the write onto another element instead, so
# the gate copy declares stage1_q one element larger and leaf four elements larger. The
# extra elements are read by no other line (every other read of stage1_q and leaf takes a
# loop index below the original bound), so they stand for the ignored write, and the proof
# shows the copy equal to the original at every register and output.
#! gate logic signed [STAGE1_W-1:0] stage1_q[LEAVES/4]; => logic signed [STAGE1_W-1:0] stage1_q[LEAVES/4+1];
#! gate logic signed [TERM_W-1:0] leaf[LEAVES]; => logic signed [TERM_W-1:0] leaf[LEAVES+4];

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
