+incdir+dv/unit/common
-f rtl/lib.f
dv/unit/lib_crc16/tb_lib_crc16.sv
