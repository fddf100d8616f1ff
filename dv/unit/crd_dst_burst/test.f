-f dv/tb/unit/crd.f
dv/unit/crd_dst_burst/tb_crd_dst_burst.sv
