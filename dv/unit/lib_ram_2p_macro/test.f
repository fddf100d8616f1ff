+incdir+dv/unit/common
-f rtl/lib.f
-f dv/sva/lib_sva.f
-f dv/unit/common/sram_models.f
dv/unit/lib_ram_2p_macro/tb_lib_ram_2p_macro.sv
