+incdir+rtl/include
+incdir+dv/tb
dv/tb/rsf_tb_pkg.sv
dv/tb/rsf_tb_harness.sv
