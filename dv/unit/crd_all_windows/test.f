-f dv/tb/unit/crd.f
dv/unit/crd_all_windows/tb_crd_all_windows.sv
