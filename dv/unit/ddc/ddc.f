+incdir+rtl
rtl/lbf_pkg.sv
rtl/lbf_ddc_table_pkg.sv
rtl/lbf_sram_2p.sv
rtl/lbf_ddc_nco.sv
rtl/lbf_ddc_mix.sv
rtl/lbf_ddc_halfband.sv
rtl/lbf_ddc.sv
dv/unit/ddc/tb_ddc.sv
