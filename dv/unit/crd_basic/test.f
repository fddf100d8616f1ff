-f dv/tb/unit/crd.f
dv/unit/crd_basic/tb_crd_basic.sv
