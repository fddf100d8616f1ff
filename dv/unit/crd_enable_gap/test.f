-f dv/tb/unit/crd.f
dv/unit/crd_enable_gap/tb_crd_enable_gap.sv
