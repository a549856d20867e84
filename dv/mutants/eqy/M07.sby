# M07 lets the scan entry rows of lbf_lineseq load in every cycle instead of the arrival
# stages E2 to E5 only. The rows are read only in the rules stage E6, and every path to E6
# runs through E1 to E5 in a row, because a fire is accepted only while no evaluation runs
# and the stage counter then steps by one. Both versions load the same four rows from the
# same read data in E2 to E5, so the rows read in E6 are equal. The rows written in other
# stages are written again before the next read.
#
# M07_miter.sv drives the original and a copy carrying the mutant with the same free
# inputs and asserts in every cycle that every output and every register other than the
# scan entry rows is equal in both copies. It also asserts the invariant that the equal
# state needs: from stage r + 3 up to E6 row r is the same in both copies. The registers
# without reset start equal, except the rows, which start free. The channel count sets
# only the width of the dead masks, so the proof runs at 16 channels. EQY could not carry
# the invariant and did not finish on this unit, so the proof is a miter. The copy's
# module is renamed so that both copies are read in one elaboration.
#
# With the deliberate test bug "if (eval_q >= STAGE_FIRST && eval_q <= STAGE_READ_LAST) begin",
# which loads each row one stage before its read data arrive, "prove.py M07 --bug" ends
# FAIL: the base case finds the rows different in the rules stage, seven cycles in.
#
#! gate module lbf_lineseq => module lbf_lineseq_mutant

[options]
mode prove
depth 10
timeout 1500

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I . lbf_pkg.sv lbf_control_pkg.sv lbf_lineseq.sv lbf_lineseq_mutant.sv M07_miter.sv --top lbf_lineseq_miter
prep -top lbf_lineseq_miter

[files]
../../../rtl/lbf_assert.svh
../../../rtl/lbf_pkg.sv
../../../rtl/lbf_control_pkg.sv
../../../rtl/lbf_lineseq.sv
lbf_lineseq_mutant.sv ../../../build/mutants/eqy/M07/lbf_lineseq.sv
M07_miter.sv
