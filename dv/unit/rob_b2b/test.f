-f dv/tb/unit/rob.f
dv/unit/rob_b2b/tb_rob_b2b.sv
