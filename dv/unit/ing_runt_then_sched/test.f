+incdir+dv/tb/unit
-f rtl/lib.f
-f dv/sva/lib_sva.f
rtl/ing/rsf_ing.v
rtl/ing/rsf_ing_flush.v
rtl/ing/rsf_ing_link.v
rtl/ing/rsf_ing_pop.v
rtl/ing/rsf_ing_rx.v
rtl/ing/rsf_ing_voq.v
dv/sva/rsf_ing_sva.sv
dv/unit/ing_runt_then_sched/tb_ing_runt_then_sched.sv
