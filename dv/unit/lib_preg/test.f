+incdir+dv/unit/common
-f rtl/lib.f
dv/unit/lib_preg/tb_lib_preg.sv
