-f dv/tb/unit/crd.f
dv/unit/crd_completion_misaligned/tb_crd_completion_misaligned.sv
