-f dv/tb/unit/rob.f
dv/unit/rob_drain/tb_rob_drain.sv
