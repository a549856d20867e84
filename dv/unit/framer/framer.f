+incdir+rtl
rtl/lbf_pkg.sv
rtl/lbf_sram_2p.sv
rtl/lbf_ols_input.sv
rtl/lbf_ols_output.sv
rtl/lbf_ols_framer.sv
dv/unit/framer/tb_framer.sv
