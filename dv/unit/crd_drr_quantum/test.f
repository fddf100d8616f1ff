-f dv/tb/unit/crd.f
dv/unit/crd_drr_quantum/tb_crd_drr_quantum.sv
