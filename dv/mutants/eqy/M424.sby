# M424 sets the valid flag of the data stage of the CRC register in reset, so that the first
# cycle after reset steps the state with a data term that holds no data. Only the main CRC
# of the bank check has a data stage, and its init is the check's start, which sets the
# state to its initial value again before it can be read.
#
# Task miter drives the original register and a copy with the mutant with the same free
# inputs, under the module's rule that init and valid never meet, and proves the state, the
# data-stage flag and, while that flag is set, the data term equal in both copies from the
# first init after a reset on. Task contract proves on lbf_control_crc alone that done_o,
# and every phase other than idle, follow a start since the reset. The bank unit reads
# crc_o only in the cycle of done_o (crc_match and crc_computed_q in lbf_cfgbank are used
# only with crc_finish), which joins the two tasks. The registers without reset start free.
#
# With the deliberate test bug "valid_q <= 1'b0; end else if (init_i) begin valid_q <= 1'b1;",
# which steps the state again in the cycle after every init, "prove.py M424 --bug" ends FAIL
# in the miter task.
#
#! gate module lbf_crc32 => module lbf_crc32_mutant

[tasks]
miter
contract

[options]
mode prove
miter: depth 3
contract: depth 4

[engines]
smtbmc bitwuzla

[script]
miter: read_slang -D SYNTHESIS -D TASK_MITER -I . lbf_crc32.sv lbf_crc32_mutant.sv M424_miter.sv --top lbf_crc32_miter
contract: read_slang -D SYNTHESIS -D TASK_CONTRACT -I . lbf_pkg.sv lbf_control_pkg.sv lbf_crc32.sv lbf_control_crc.sv M424_miter.sv --top lbf_control_crc_contract
prep
flatten

[files]
../../../rtl/lbf_assert.svh
../../../rtl/lbf_pkg.sv
../../../rtl/lbf_control_pkg.sv
../../../rtl/lbf_crc32.sv
../../../rtl/lbf_control_crc.sv
lbf_crc32_mutant.sv ../../../build/mutants/eqy/M424/lbf_crc32.sv
M424_miter.sv
