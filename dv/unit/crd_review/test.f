-f dv/tb/unit/crd.f
dv/unit/crd_review/tb_crd_review.sv
