+incdir+rtl
rtl/lbf_pkg.sv
rtl/lbf_ingest.sv
dv/unit/ingest/tb_ingest.sv
