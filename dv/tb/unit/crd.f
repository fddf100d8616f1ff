-f rtl/lib.f
-f dv/sva/lib_sva.f
dv/sva/rsf_crd_sva.sv
dv/sva/rsf_crd_src_arb_sva.sv
rtl/crd/rsf_crd.v
rtl/crd/rsf_crd_ctl.v
rtl/crd/rsf_crd_feed.v
rtl/crd/rsf_crd_dst.v
rtl/crd/rsf_crd_dst_arb.v
rtl/crd/rsf_crd_dst_out.v
rtl/crd/rsf_crd_dst_word.v
rtl/crd/rsf_crd_grant.v
rtl/crd/rsf_crd_lanes.v
rtl/crd/rsf_crd_msg.v
rtl/crd/rsf_crd_rx.v
rtl/crd/rsf_crd_sched.v
rtl/crd/rsf_crd_space.v
rtl/crd/rsf_crd_src.v
rtl/crd/rsf_crd_src_arb.v
rtl/crd/rsf_crd_src_flow.v
rtl/crd/rsf_crd_src_out.v
rtl/crd/rsf_crd_table.v
+incdir+dv/tb/unit
dv/tb/unit/crd_if.sv
dv/tb/unit/crd_tb_pkg.sv
dv/tb/unit/crd_harness.sv
