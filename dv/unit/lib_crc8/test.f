+incdir+dv/unit/common
-f rtl/lib.f
dv/unit/lib_crc8/tb_lib_crc8.sv
