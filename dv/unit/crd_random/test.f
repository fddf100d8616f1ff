-f dv/tb/unit/crd.f
dv/unit/crd_random/tb_crd_random.sv
