-f dv/tb/unit/rob.f
dv/unit/rob_sync/tb_rob_sync.sv
