-f dv/tb/unit/rob.f
dv/unit/rob_sched/tb_rob_sched.sv
