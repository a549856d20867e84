+incdir+rtl
rtl/lbf_pkg.sv
rtl/lbf_reset_sync.sv
rtl/lbf_sram_1p.sv
rtl/lbf_sram_2p.sv
rtl/lbf_ingest.sv
rtl/lbf_chbuf.sv
rtl/lbf_delaygen.sv
rtl/lbf_apod.sv
rtl/lbf_bfsum.sv
rtl/lbf_ols_framer.sv
rtl/lbf_fft.sv
rtl/lbf_pair_reorder.sv
rtl/lbf_specfilt.sv
rtl/lbf_ddc.sv
rtl/lbf_packer.sv
rtl/lbf_control.sv
rtl/lbf_top.sv
