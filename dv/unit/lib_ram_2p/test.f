+incdir+dv/unit/common
-f rtl/lib.f
-f dv/sva/lib_sva.f
dv/unit/lib_ram_2p/tb_lib_ram_2p.sv
