-f dv/tb/unit/rob.f
dv/unit/rob_stamp_age/tb_rob_stamp_age.sv
