+incdir+dv/unit/common
-f rtl/lib.f
-f dv/sva/lib_sva.f
dv/unit/lib_seqcmp_chk/tb_lib_seqcmp_chk.sv
