-f rtl/lib.f
-f dv/sva/lib_sva.f
dv/sva/rsf_rob_free_formal_sva.sv
dv/sva/rsf_rob_sva.sv
rtl/rob/rsf_rob.v
rtl/rob/rsf_rob_flush.v
rtl/rob/rsf_rob_free.v
rtl/rob/rsf_rob_tab.v
rtl/rob/rsf_rob_ocode.v
rtl/rob/rsf_rob_loss.v
rtl/rob/rsf_rob_wpipe.v
rtl/rob/rsf_rob_lowest.v
rtl/rob/rsf_rob_mem.v
rtl/rob/rsf_rob_out.v
rtl/rob/rsf_rob_in.v
rtl/rob/rsf_rob_write.v
rtl/rob/rsf_rob_wnext.v
rtl/rob/rsf_rob_wread.v
dv/tb/unit/rob_rel_model.sv
+incdir+dv/tb/unit
dv/tb/unit/rob_if.sv
dv/tb/unit/rob_tb_pkg.sv
dv/tb/unit/rob_harness.sv
