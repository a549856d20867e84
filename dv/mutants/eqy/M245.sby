# M245 loads the tag, the beams, the gain entries and the segment fraction of a sample in
# every tick cycle instead of only with a sample, because rf_valid_i is high only in tick
# cycles. Those registers then differ from the original in periods without a sample, and
# the registers behind them load in every cycle of their phase, so the difference moves
# down the unit, always in periods whose valid bit is clear. Stage 1 reads mix_parity_o,
# mix_tag_o and mix_data_o only with mix_valid_o. The strict alternation of the tick
# matters, because beams 2 and 3 are gained a cycle after beams 0 and 1 from the same
# beam register.
#
# M245_miter.sv drives the unit and a copy carrying the mutant with the same inputs. Its
# time base is the lock, tick and tick_next logic of lbf_ingest (the tick is low until the
# lock and alternates from then on), samples come in tick cycles only, and every other
# input is free in every cycle. It asserts in every cycle that mix_valid_o, the valid bits
# and the line parity are equal, with mix_parity_o, mix_tag_o and mix_data_o equal while
# mix_valid_o is high. It also asserts the invariants that this needs: the data and
# parity registers of each step of the unit are equal while the valid bit of that step is
# set, a sample enters only after the lock, and the tick copies follow the tick. Reset is
# applied in the first cycle only, and the registers without reset start free and
# independent in the two copies, except those of the NCO below. k-induction proves the
# whole set.
#
# A comparison of two copies of a product or of the NCO tables on equal operands did not
# finish within 15 minutes, even for the 17 x 8 bit gain product alone. The copy is
# therefore edited to read the NCO outputs of the original, and the gain, the gained
# beams and the mixed beams of the original where the valid bit of their operands is set
# (new ports shared_*). The NCO is not mutated, it takes the same inputs in both copies
# once the tick copies agree, which the miter proves, and its registers without reset are
# taken to start equal, so its outputs are those of the original in every cycle. The gain,
# the gained beams and the mixed beams are the same function of the same operands in
# both copies (the gain entries and the fraction, the beam and gain registers, the gained
# beams and the NCO outputs), and the invariants make those operands equal where the
# valid bit is set. On every state that meets the invariants the edited copy therefore
# makes the same moves and gives the same outputs as the mutant, so from reset both pairs
# run the same, and the outputs agree for the mutant. The copy's module is renamed so
# that both copies are read in one elaboration, and the tables are mapped to logic.
#
# With the deliberate test bug "if (!tick_q) begin", which loads the sample registers in
# the second cycle, "prove.py M245 --bug" ends UNKNOWN: induction fails on the equal gain
# entries behind a sample. The base case of two cycles ends before the lock.
#
#! gate module lbf_ddc_mix => module lbf_ddc_mix_mutant
#! gate     output logic signed [MIX_W-1:0] mix_data_o[NUM_CHANNELS] =>     output logic signed [MIX_W-1:0] mix_data_o[NUM_CHANNELS], input logic [GAIN_W-1:0] shared_gain_i, input logic signed [MIX_W-1:0] shared_gained_i[2], input logic signed [MIX_W-1:0] shared_mixed_i[4], input logic signed [15:0] shared_cos_i, input logic signed [15:0] shared_nsin_i
#! gate       gain1_q   <= gain; =>       gain1_q   <= valid0_q ? shared_gain_i : gain;
#! gate       gained_lo_q <= gained; =>       gained_lo_q <= valid1_q ? shared_gained_i : gained;
#! gate       gained_hi_q <= gained; =>       gained_hi_q <= valid1_q ? shared_gained_i : gained;
#! gate     if (!tick_q) mixed_lo_q <= mixed; =>     if (!tick_q) mixed_lo_q <= valid2_q ? shared_mixed_i : mixed;
#! gate       mix_data_o[c+4] = mixed[c]; =>       mix_data_o[c+4] = mix_valid_o ? shared_mixed_i[c] : mixed[c];
#! gate     assign product_i = mix_in[k] * nco_cos; =>     assign product_i = mix_in[k] * shared_cos_i;
#! gate     assign product_q = mix_in[k] * nco_nsin; =>     assign product_q = mix_in[k] * shared_nsin_i;

[options]
mode prove
depth 2
timeout 1500

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I . lbf_pkg.sv lbf_ddc_table_pkg.sv lbf_tick_copy.sv lbf_ddc_nco.sv lbf_ddc_mix.sv lbf_ddc_mix_mutant.sv M245_miter.sv --top lbf_ddc_mix_miter
prep -top lbf_ddc_mix_miter
memory
opt_clean

[files]
../../../rtl/lbf_assert.svh
../../../rtl/lbf_pkg.sv
../../../rtl/lbf_ddc_table_pkg.sv
../../../rtl/lbf_tick_copy.sv
../../../rtl/lbf_ddc_nco.sv
../../../rtl/lbf_ddc_mix.sv
lbf_ddc_mix_mutant.sv ../../../build/mutants/eqy/M245/lbf_ddc_mix.sv
M245_miter.sv
