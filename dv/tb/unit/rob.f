-f rtl/lib.f
-f dv/sva/lib_sva.f
rtl/rob/rsf_rob.v
rtl/rob/rsf_rob_free.v
rtl/rob/rsf_rob_win.v
+incdir+dv/tb/unit
dv/tb/unit/rob_if.sv
dv/tb/unit/rob_tb_pkg.sv
dv/tb/unit/rob_harness.sv
