-f dv/tb/unit/crd.f
dv/unit/crd_enable_gap_lists/tb_crd_enable_gap_lists.sv
