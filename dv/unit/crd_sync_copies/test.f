-f dv/tb/unit/crd.f
dv/unit/crd_sync_copies/tb_crd_sync_copies.sv
