-f dv/tb/unit/crd.f
dv/unit/crd_big_backlog/tb_crd_big_backlog.sv
