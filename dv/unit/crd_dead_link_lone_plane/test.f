-f dv/tb/unit/crd.f
dv/unit/crd_dead_link_lone_plane/tb_crd_dead_link_lone_plane.sv
