+incdir+dv/unit/common
+incdir+dv/tb/unit
-f rtl/lib.f
-f dv/sva/lib_sva.f
rtl/spr/rsf_spr_pick.v
rtl/spr/rsf_spr_credit.v
rtl/spr/rsf_spr_mode.v
rtl/spr/rsf_spr_close.v
rtl/spr/rsf_spr_health.v
rtl/spr/rsf_spr_rx.v
rtl/spr/rsf_spr_tx.v
rtl/spr/rsf_spr_sel.v
rtl/spr/rsf_spr.v
dv/sva/rsf_spr_sva.sv
dv/unit/spr_ctl_mask/tb_spr_ctl_mask.sv
