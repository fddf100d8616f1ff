+incdir+dv/unit/common
-f rtl/lib.f
-f dv/sva/lib_sva.f
dv/unit/lib_secded_w/tb_lib_secded_w.sv
