-f dv/tb/unit/rob.f
dv/unit/rob_behind/tb_rob_behind.sv
