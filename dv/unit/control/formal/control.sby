[options]
mode prove
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -I . lbf_pkg.sv lbf_control_pkg.sv lbf_selftest_sig_pkg.sv lbf_selftest_pkg.sv lbf_sram_free.sv lbf_crc32.sv lbf_control_crc.sv lbf_regs.sv lbf_cfgbank.sv lbf_lineseq.sv lbf_selftest.sv lbf_control.sv lbf_control_formal.sv --top lbf_control_formal
prep -top lbf_control_formal

[files]
../../../../rtl/lbf_assert.svh
../../../../rtl/lbf_pkg.sv
../../../../rtl/lbf_control_pkg.sv
../../../../rtl/lbf_selftest_sig_pkg.sv
../../../../rtl/lbf_selftest_pkg.sv
lbf_sram_free.sv
../../../../rtl/lbf_crc32.sv
../../../../rtl/lbf_control_crc.sv
../../../../rtl/lbf_regs.sv
../../../../rtl/lbf_cfgbank.sv
../../../../rtl/lbf_lineseq.sv
../../../../rtl/lbf_selftest.sv
../../../../rtl/lbf_control.sv
lbf_control_formal.sv
