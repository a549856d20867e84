-f rtl/lbf.f
dv/unit/backend/tb_backend_chain.sv
