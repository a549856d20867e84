# M132 resets pending_bank_q to 1 instead of 0. The register is read only when a read
# block starts (start, and rd_bank_q loaded at start), which needs pending_q. pending_q is
# reset to 0 and set only by the end of a written block, which loads pending_bank_q in the
# same cycle, so the reset value is never read. The proof shows that both versions,
# started from reset, give the same outputs in every cycle, with further resets allowed
# at any time.
#
# pending_q and pending_bank_q are left unmatched, so that each partition that reads them
# carries its own copy and PDR can find the invariant that ties them. One simulated reset
# cycle sets the initial state. The reset is made synchronous first, because sim leaves
# the asynchronous-load flops of read_slang partly undefined. The RAM wrappers are black
# boxes on both sides, so their addresses are compared as outputs.

[gold]
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv rtl/lbf_sram_2p.sv rtl/lbf_ols_output.sv --blackboxed-module lbf_sram_2p --top lbf_ols_output
prep -top lbf_ols_output
memory
flatten
async2sync
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w

[gate]
read_slang -D SYNTHESIS -I rtl rtl/lbf_pkg.sv rtl/lbf_sram_2p.sv build/mutants/eqy/M132/lbf_ols_output.sv --blackboxed-module lbf_sram_2p --top lbf_ols_output
prep -top lbf_ols_output
memory
flatten
async2sync
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w

[match *]
gold-nomatch pending_q
gold-nomatch pending_bank_q
gate-nomatch pending_q
gate-nomatch pending_bank_q

[strategy pdr]
use sby
engine abc pdr
