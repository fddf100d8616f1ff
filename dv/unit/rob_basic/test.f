-f dv/tb/unit/rob.f
dv/unit/rob_basic/tb_rob_basic.sv
