+incdir+dv/unit/common
-f rtl/lib.f
dv/unit/lib_ram_sp/tb_lib_ram_sp.sv
