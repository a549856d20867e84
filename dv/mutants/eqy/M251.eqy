# M251 is the fault of M324 on the same line: the NCO phase loads in every tick cycle
# instead of only with a sample. The proof is that of M324 and reads its harness,
# M324_harness.sv, which stands for lbf_ingest and lbf_ddc_mix.
#
#! both     output logic signed [15:0] cos_o, =>     output logic signed [15:0] cos_seen_o,
#! both     output logic signed [15:0] nsin_o  // minus sine, for the lower sideband =>     output logic signed [15:0] nsin_seen_o
#! both   // PHASE, tick cycle => logic signed [15:0] cos_o, nsin_o; logic valid0_q, valid1_q, valid2_q; always_ff @(posedge clk_i or negedge rst_ni) if (!rst_ni) begin valid0_q <= 1'b0; valid1_q <= 1'b0; valid2_q <= 1'b0; end else begin if (tick_i) valid0_q <= valid_i; if (!tick_i) valid1_q <= valid0_q; if (tick_i) valid2_q <= valid1_q; end assign cos_seen_o = valid2_q ? cos_o : '0; assign nsin_seen_o = valid2_q ? nsin_o : '0;
#! both   assign u = phase_q[NCO_STEP_W-1:RESIDUE_W] + NCO_PHASE_W'(phase_q[RESIDUE_W-1]); =>   assign u = phase_q[NCO_STEP_W-1:RESIDUE_W] + NCO_PHASE_W'(phase_q[RESIDUE_W-1]); logic [NCO_STEP_W-1:0] phase_seen; logic [NCO_PHASE_W-1:0] u_seen; assign phase_seen = valid0_q ? phase_q : '0; assign u_seen = phase_seen[NCO_STEP_W-1:RESIDUE_W] + NCO_PHASE_W'(phase_seen[RESIDUE_W-1]);
#! both       sine_q    <= table_sine(u); =>       sine_q    <= valid0_q ? table_sine(u_seen) : table_sine(u);
#! both       cosine_q  <= table_sine(u + NCO_PHASE_W'(1 << QUARTER_W)); =>       cosine_q  <= valid0_q ? table_sine(u_seen + NCO_PHASE_W'(1 << QUARTER_W)) : table_sine(u + NCO_PHASE_W'(1 << QUARTER_W));
#! both       residue_q <= phase_q[RESIDUE_W-1:0]; =>       residue_q <= valid0_q ? phase_seen[RESIDUE_W-1:0] : phase_q[RESIDUE_W-1:0];
#! both   assign cosine = cosine_q - 16'(cosine_step >>> NCO_SLOPE_SHIFT); =>   assign cosine = cosine_q - 16'(cosine_step >>> NCO_SLOPE_SHIFT); logic signed [15:0] sine_seen, cosine_seen; logic [RESIDUE_W-1:0] residue_seen; logic signed [SLOPE_W-1:0] slope_seen; logic signed [PRODUCT_W-1:0] sine_step_seen, cosine_step_seen; logic signed [15:0] sine_out_seen, cosine_out_seen; assign sine_seen = valid1_q ? sine_q : '0; assign cosine_seen = valid1_q ? cosine_q : '0; assign residue_seen = valid1_q ? residue_q : '0; assign slope_seen = lbf_ddc_nco_slope(residue_seen); assign sine_step_seen = cosine_seen * slope_seen + PRODUCT_W'(1 << (NCO_SLOPE_SHIFT - 1)); assign cosine_step_seen = sine_seen * slope_seen + PRODUCT_W'(1 << (NCO_SLOPE_SHIFT - 1)); assign sine_out_seen = sine_seen + 16'(sine_step_seen >>> NCO_SLOPE_SHIFT); assign cosine_out_seen = cosine_seen - 16'(cosine_step_seen >>> NCO_SLOPE_SHIFT);
#! both       cos_o  <= cosine; =>       cos_o  <= valid1_q ? cosine_out_seen : cosine;
#! both       nsin_o <= -sine; =>       nsin_o <= valid1_q ? -sine_out_seen : -sine;

[gold]
read_slang --keep-hierarchy -D SYNTHESIS -I rtl rtl/lbf_pkg.sv rtl/lbf_ddc_table_pkg.sv build/mutants/eqy/M251/gold/lbf_ddc_nco.sv dv/mutants/eqy/M324_harness.sv --top lbf_ddc_nco_harness
prep -top lbf_ddc_nco_harness
memory
flatten
opt_clean -purge
async2sync
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w lbf_ddc_nco_harness

[gate]
read_slang --keep-hierarchy -D SYNTHESIS -I rtl rtl/lbf_pkg.sv rtl/lbf_ddc_table_pkg.sv build/mutants/eqy/M251/lbf_ddc_nco.sv dv/mutants/eqy/M324_harness.sv --top lbf_ddc_nco_harness
prep -top lbf_ddc_nco_harness
memory
flatten
opt_clean -purge
async2sync
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w lbf_ddc_nco_harness

[match *]
nodefault
gold-match u_nco.phase_seen
gold-match u_nco.sine_seen
gold-match u_nco.cosine_seen
gold-match u_nco.residue_seen

[strategy pdr]
use sby
engine abc pdr
