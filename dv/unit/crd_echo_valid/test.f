-f dv/tb/unit/crd.f
dv/unit/crd_echo_valid/tb_crd_echo_valid.sv
