+incdir+dv/unit/common
-f rtl/lib.f
dv/unit/lib_secded_w/tb_lib_secded_w.sv
