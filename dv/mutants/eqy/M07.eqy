# M07 lets the scan entry rows of lbf_lineseq load in every cycle instead of evaluation
# stages 2 to 5. The rows are read only in stage 6, and every path to stage 6 passes
# stages 2 to 5 in a row, which load all four rows again. The proof shows that both
# versions, started from reset, give the same outputs in every cycle.
#
# The evaluation counter, the names decoded from it, the rows and the stage 6 terms are
# left unmatched, so that each partition carries its own copy of the counter. One simulated
# reset cycle sets the initial state, and PDR proves the partitions from that state. The
# reset is made synchronous first, because sim leaves the asynchronous-load flops of
# read_slang partly undefined.
#
# eval_busy_o is decoded from the counter, and as a port it would cut the counter out of
# the partitions, so it is turned into an internal net and left out of the comparison. The
# mutated line only loads the rows, and the counter does not depend on them.

[gold]
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv rtl/lbf_control_pkg.sv rtl/lbf_lineseq.sv --top lbf_lineseq
prep -top lbf_lineseq
memory
flatten
delete -port lbf_lineseq/eval_busy_o
async2sync
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w

[gate]
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv rtl/lbf_control_pkg.sv build/mutants/eqy/M07/lbf_lineseq.sv --top lbf_lineseq
prep -top lbf_lineseq
memory
flatten
delete -port lbf_lineseq/eval_busy_o
async2sync
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w

[match *]
gold-nomatch eval_q
gold-nomatch entry_rows_q*
gold-nomatch entry
gold-nomatch blocks
gold-nomatch legal
gold-nomatch front_ok
gold-nomatch back_ok
gold-nomatch arrive_row
gold-nomatch issue_row
gold-nomatch decide
gold-nomatch eval_busy*
gate-nomatch eval_q
gate-nomatch entry_rows_q*
gate-nomatch entry
gate-nomatch blocks
gate-nomatch legal
gate-nomatch front_ok
gate-nomatch back_ok
gate-nomatch arrive_row
gate-nomatch issue_row
gate-nomatch decide
gate-nomatch eval_busy*

[strategy pdr]
use sby
engine abc pdr
