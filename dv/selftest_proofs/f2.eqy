# The deliberate test bug f2 raises the aperture valid ap_valid_o in the second cycle of
# a period as well. The valid and its tag are read only by assertions (in the beam sum and
# the top level), so a build with SYNTHESIS defined drops both registers, and the proof
# shows the planted block equal to the original at every output of lbf_top.
#
# The block is read whole at 16 channels, the size of the self-test that plants the bug.
# Only lbf_apod.sv differs between the copies, so every module other than the top level,
# the aperture unit and the beam sum is the same elaboration of the same source in both.
# Those modules stay black boxes, matched by instance: the proof shows their inputs equal,
# and it does not depend on their contents. The purge after the flatten drops the port names
# of the two flattened units, so that each net is matched once.

[gold]
read_slang --keep-hierarchy -D SYNTHESIS -I rtl rtl/lbf_pkg.sv rtl/lbf_reset_sync.sv rtl/lbf_tick_copy.sv rtl/lbf_tick_fanout.sv rtl/lbf_sram_1p.sv rtl/lbf_sram_2p.sv rtl/lbf_ingest.sv rtl/lbf_chbuf.sv rtl/lbf_delaygen_pkg.sv rtl/lbf_delaygen.sv rtl/lbf_apod_pkg.sv rtl/lbf_apod.sv rtl/lbf_bfsum.sv rtl/lbf_cascade_fifo.sv rtl/lbf_cascade.sv rtl/lbf_ols_framer.sv rtl/lbf_fft.sv rtl/lbf_pair_reorder.sv rtl/lbf_specfilt.sv rtl/lbf_ddc.sv rtl/lbf_packer.sv rtl/lbf_control_pkg.sv rtl/lbf_selftest_sig_pkg.sv rtl/lbf_selftest_pkg.sv rtl/lbf_selftest.sv rtl/lbf_crc32.sv rtl/lbf_control_crc.sv rtl/lbf_regs.sv rtl/lbf_cfgbank.sv rtl/lbf_lineseq.sv rtl/lbf_control.sv rtl/lbf_packer_fifo.sv rtl/lbf_chbuf_window.sv rtl/lbf_chbuf_group.sv rtl/lbf_fft_twiddle_pkg.sv rtl/lbf_fft_delay.sv rtl/lbf_fft_shuffle.sv rtl/lbf_fft_rotator.sv rtl/lbf_fft_stage.sv rtl/lbf_dg_isqrt.sv rtl/lbf_dg_init.sv rtl/lbf_dg_tracker.sv rtl/lbf_dg_base.sv rtl/lbf_dg_copy.sv rtl/lbf_specfilt_fir.sv rtl/lbf_ols_input.sv rtl/lbf_ols_output.sv rtl/lbf_interp_coef_pkg.sv rtl/lbf_bfsum_lane.sv rtl/lbf_bfsum_tree.sv rtl/lbf_ddc_table_pkg.sv rtl/lbf_ddc_nco.sv rtl/lbf_ddc_mix.sv rtl/lbf_ddc_engine.sv rtl/lbf_ddc_tracker.sv rtl/lbf_ddc_claim_pipe.sv rtl/lbf_ddc_tap_pick.sv rtl/lbf_ddc_stage1.sv rtl/lbf_ddc_stage2.sv rtl/lbf_ddc_stage3.sv rtl/lbf_apod_init.sv rtl/lbf_apod_pair.sv rtl/lbf_apod_copy.sv rtl/lbf_apod_lookup.sv rtl/lbf_top.sv --top lbf_top -G NUM_CHANNELS=16
hierarchy -top lbf_top
blackbox lbf_top lbf_apod$* lbf_bfsum$* %u %u %n
prep -top lbf_top
memory_map
flatten
opt_clean -purge

[gate]
read_slang --keep-hierarchy -D SYNTHESIS -I rtl rtl/lbf_pkg.sv rtl/lbf_reset_sync.sv rtl/lbf_tick_copy.sv rtl/lbf_tick_fanout.sv rtl/lbf_sram_1p.sv rtl/lbf_sram_2p.sv rtl/lbf_ingest.sv rtl/lbf_chbuf.sv rtl/lbf_delaygen_pkg.sv rtl/lbf_delaygen.sv rtl/lbf_apod_pkg.sv build/selftest_proofs/f2/lbf_apod.sv rtl/lbf_bfsum.sv rtl/lbf_cascade_fifo.sv rtl/lbf_cascade.sv rtl/lbf_ols_framer.sv rtl/lbf_fft.sv rtl/lbf_pair_reorder.sv rtl/lbf_specfilt.sv rtl/lbf_ddc.sv rtl/lbf_packer.sv rtl/lbf_control_pkg.sv rtl/lbf_selftest_sig_pkg.sv rtl/lbf_selftest_pkg.sv rtl/lbf_selftest.sv rtl/lbf_crc32.sv rtl/lbf_control_crc.sv rtl/lbf_regs.sv rtl/lbf_cfgbank.sv rtl/lbf_lineseq.sv rtl/lbf_control.sv rtl/lbf_packer_fifo.sv rtl/lbf_chbuf_window.sv rtl/lbf_chbuf_group.sv rtl/lbf_fft_twiddle_pkg.sv rtl/lbf_fft_delay.sv rtl/lbf_fft_shuffle.sv rtl/lbf_fft_rotator.sv rtl/lbf_fft_stage.sv rtl/lbf_dg_isqrt.sv rtl/lbf_dg_init.sv rtl/lbf_dg_tracker.sv rtl/lbf_dg_base.sv rtl/lbf_dg_copy.sv rtl/lbf_specfilt_fir.sv rtl/lbf_ols_input.sv rtl/lbf_ols_output.sv rtl/lbf_interp_coef_pkg.sv rtl/lbf_bfsum_lane.sv rtl/lbf_bfsum_tree.sv rtl/lbf_ddc_table_pkg.sv rtl/lbf_ddc_nco.sv rtl/lbf_ddc_mix.sv rtl/lbf_ddc_engine.sv rtl/lbf_ddc_tracker.sv rtl/lbf_ddc_claim_pipe.sv rtl/lbf_ddc_tap_pick.sv rtl/lbf_ddc_stage1.sv rtl/lbf_ddc_stage2.sv rtl/lbf_ddc_stage3.sv rtl/lbf_apod_init.sv rtl/lbf_apod_pair.sv rtl/lbf_apod_copy.sv rtl/lbf_apod_lookup.sv rtl/lbf_top.sv --top lbf_top -G NUM_CHANNELS=16
hierarchy -top lbf_top
blackbox lbf_top lbf_apod$* lbf_bfsum$* %u %u %n
prep -top lbf_top
memory_map
flatten
opt_clean -purge

[strategy sat]
use sat
depth 1
