+incdir+rtl
rtl/lbf_pkg.sv
rtl/lbf_sram_2p.sv
rtl/lbf_packer_fifo.sv
rtl/lbf_packer.sv
dv/unit/packer/tb_packer.sv
