+incdir+rtl
rtl/lbf_pkg.sv
rtl/lbf_sram_1p.sv
rtl/lbf_sram_2p.sv
rtl/lbf_fft_twiddle_pkg.sv
rtl/lbf_fft_delay.sv
rtl/lbf_fft_shuffle.sv
rtl/lbf_fft_rotator.sv
rtl/lbf_fft_stage.sv
rtl/lbf_fft.sv
rtl/lbf_pair_reorder.sv
rtl/lbf_specfilt_fir.sv
rtl/lbf_specfilt.sv
rtl/lbf_ols_input.sv
rtl/lbf_ols_output.sv
rtl/lbf_ols_framer.sv
rtl/lbf_ddc_table_pkg.sv
rtl/lbf_ddc_nco.sv
rtl/lbf_ddc_mix.sv
rtl/lbf_ddc_halfband.sv
rtl/lbf_ddc.sv
rtl/lbf_packer_fifo.sv
rtl/lbf_packer.sv
dv/unit/backend/tb_backend_order.sv
