+incdir+rtl
rtl/lbf_pkg.sv
rtl/lbf_sram_1p.sv
rtl/lbf_specfilt_fir.sv
rtl/lbf_specfilt.sv
dv/unit/specfilt/tb_lbf_specfilt.sv
