+incdir+dv/unit/common
-f rtl/lib.f
-f dv/sva/lib_sva.f
dv/unit/lib_rr_arb/tb_lib_rr_arb.sv
