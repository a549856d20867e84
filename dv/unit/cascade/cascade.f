+incdir+rtl
rtl/lbf_pkg.sv
rtl/lbf_sram_2p.sv
rtl/lbf_cascade_fifo.sv
rtl/lbf_cascade.sv
dv/unit/cascade/tb_cascade.sv
