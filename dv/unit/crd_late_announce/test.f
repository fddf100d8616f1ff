-f dv/tb/unit/crd.f
dv/unit/crd_late_announce/tb_crd_late_announce.sv
