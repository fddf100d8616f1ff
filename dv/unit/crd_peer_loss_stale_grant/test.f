-f dv/tb/unit/crd.f
dv/unit/crd_peer_loss_stale_grant/tb_crd_peer_loss_stale_grant.sv
