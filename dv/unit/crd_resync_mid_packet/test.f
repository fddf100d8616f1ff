-f dv/tb/unit/crd.f
dv/unit/crd_resync_mid_packet/tb_crd_resync_mid_packet.sv
