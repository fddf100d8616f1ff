-f dv/tb/unit/rob.f
dv/unit/rob_allwin/tb_rob_allwin.sv
