-f dv/tb/unit/rob.f
dv/unit/rob_restart_stamp/tb_rob_restart_stamp.sv
