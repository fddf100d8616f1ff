-f dv/tb/unit/crd.f
dv/unit/crd_ctl_burst/tb_crd_ctl_burst.sv
