-f dv/tb/unit/crd.f
dv/unit/crd_go_b4/tb_crd_go_b4.sv
