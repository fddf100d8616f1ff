-f dv/tb/unit/crd.f
dv/unit/crd_dead_link/tb_crd_dead_link.sv
