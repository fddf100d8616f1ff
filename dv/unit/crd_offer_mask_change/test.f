-f dv/tb/unit/crd.f
dv/unit/crd_offer_mask_change/tb_crd_offer_mask_change.sv
