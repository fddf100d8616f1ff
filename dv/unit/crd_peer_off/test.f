-f dv/tb/unit/crd.f
dv/unit/crd_peer_off/tb_crd_peer_off.sv
