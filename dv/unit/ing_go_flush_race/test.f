+incdir+dv/tb/unit
-f rtl/lib.f
-f dv/sva/lib_sva.f
rtl/ing/rsf_ing.v
rtl/ing/rsf_ing_flush.v
rtl/ing/rsf_ing_link.v
rtl/ing/rsf_ing_pop.v
rtl/ing/rsf_ing_rx.v
rtl/ing/rsf_ing_voq.v
rtl/crd/rsf_crd_feed.v
rtl/crd/rsf_crd_lanes.v
rtl/crd/rsf_crd_src.v
rtl/crd/rsf_crd_src_arb.v
rtl/crd/rsf_crd_src_flow.v
rtl/crd/rsf_crd_src_out.v
rtl/crd/rsf_crd_table.v
dv/sva/rsf_ing_sva.sv
dv/sva/rsf_crd_src_arb_sva.sv
dv/unit/ing_go_flush_race/tb_ing_go_flush_race.sv
