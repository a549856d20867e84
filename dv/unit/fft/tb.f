+incdir+rtl
rtl/lbf_pkg.sv
rtl/lbf_sram_2p.sv
rtl/lbf_fft_twiddle_pkg.sv
rtl/lbf_fft_delay.sv
rtl/lbf_fft_shuffle.sv
rtl/lbf_fft_rotator.sv
rtl/lbf_fft_stage.sv
rtl/lbf_fft.sv
rtl/lbf_pair_reorder.sv
dv/unit/fft/fft_block_checker.sv
dv/unit/fft/tb_lbf_fft.sv
