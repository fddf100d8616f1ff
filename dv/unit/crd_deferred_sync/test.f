-f dv/tb/unit/crd.f
dv/unit/crd_deferred_sync/tb_crd_deferred_sync.sv
