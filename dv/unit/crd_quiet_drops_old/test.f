-f dv/tb/unit/crd.f
dv/unit/crd_quiet_drops_old/tb_crd_quiet_drops_old.sv
