+incdir+dv/unit/common
-f rtl/lib.f
dv/sva/rsf_preg_sva.sv
dv/unit/lib_preg/tb_lib_preg.sv
