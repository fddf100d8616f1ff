-f dv/tb/unit/rob.f
dv/unit/rob_ecc/tb_rob_ecc.sv
