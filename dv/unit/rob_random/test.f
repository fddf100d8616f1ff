-f dv/tb/unit/rob.f
dv/unit/rob_random/tb_rob_random.sv
