-f dv/tb/unit/rob.f
dv/unit/rob_restart_plane_gate/tb_rob_restart_plane_gate.sv
