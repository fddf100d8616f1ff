-f dv/tb/unit/crd.f
dv/unit/crd_flush_lanes/tb_crd_flush_lanes.sv
