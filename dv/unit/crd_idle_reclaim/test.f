-f dv/tb/unit/crd.f
dv/unit/crd_idle_reclaim/tb_crd_idle_reclaim.sv
