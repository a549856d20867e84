-f dv/unit/backend/chain.f
dv/unit/backend/tb_backend_order.sv
