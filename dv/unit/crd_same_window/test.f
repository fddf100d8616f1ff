-f dv/tb/unit/crd.f
dv/unit/crd_same_window/tb_crd_same_window.sv
