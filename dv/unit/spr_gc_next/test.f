+incdir+dv/unit/common
+incdir+dv/tb/unit
-f rtl/lib.f
-f dv/sva/lib_sva.f
rtl/spr/rsf_spr_pick.v
rtl/spr/rsf_spr_credit.v
dv/unit/spr_gc_next/tb_spr_gc_next.sv
