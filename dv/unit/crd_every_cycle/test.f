-f dv/tb/unit/crd.f
dv/unit/crd_every_cycle/tb_crd_every_cycle.sv
