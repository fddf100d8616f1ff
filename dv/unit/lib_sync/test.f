+incdir+dv/unit/common
-f rtl/lib.f
dv/unit/lib_sync/tb_lib_sync.sv
