-f dv/tb/unit/crd.f
dv/unit/crd_refresh_load/tb_crd_refresh_load.sv
