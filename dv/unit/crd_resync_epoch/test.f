-f dv/tb/unit/crd.f
dv/unit/crd_resync_epoch/tb_crd_resync_epoch.sv
