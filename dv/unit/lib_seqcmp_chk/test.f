+incdir+dv/unit/common
-f rtl/lib.f
dv/unit/lib_seqcmp_chk/tb_lib_seqcmp_chk.sv
