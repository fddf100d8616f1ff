+incdir+rtl/include
+incdir+dv/tb
dv/tb/rsf_tb_pkg.sv
dv/tb/rsf_ram_tap_pkg.sv
dv/tb/rsf_ram_sp_tap.sv
dv/tb/rsf_ram_2p_tap.sv
dv/tb/rsf_tb_harness.sv
