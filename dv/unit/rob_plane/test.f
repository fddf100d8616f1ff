-f dv/tb/unit/rob.f
dv/unit/rob_plane/tb_rob_plane.sv
