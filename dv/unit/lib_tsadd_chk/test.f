+incdir+dv/unit/common
-f rtl/lib.f
dv/unit/lib_tsadd_chk/tb_lib_tsadd_chk.sv
