-f dv/tb/unit/crd.f
dv/unit/crd_ecc/tb_crd_ecc.sv
