+incdir+rtl
+incdir+dv/unit/control
rtl/lbf_pkg.sv
rtl/lbf_sram_1p.sv
rtl/lbf_sram_2p.sv
rtl/lbf_control_pkg.sv
rtl/lbf_selftest_sig_pkg.sv
rtl/lbf_selftest_pkg.sv
rtl/lbf_selftest.sv
rtl/lbf_crc32.sv
rtl/lbf_control_crc.sv
rtl/lbf_regs.sv
rtl/lbf_cfgbank.sv
rtl/lbf_lineseq.sv
rtl/lbf_control.sv
dv/unit/control/lbf_control_tb.sv
