+incdir+dv/unit/common
-f rtl/lib.f
dv/unit/lib_secded/tb_lib_secded.sv
