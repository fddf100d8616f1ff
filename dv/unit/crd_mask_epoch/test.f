-f dv/tb/unit/crd.f
dv/unit/crd_mask_epoch/tb_crd_mask_epoch.sv
