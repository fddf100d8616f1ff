-f dv/tb/unit/crd.f
dv/unit/crd_peer_lost/tb_crd_peer_lost.sv
