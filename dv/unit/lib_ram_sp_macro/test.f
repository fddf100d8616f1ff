+incdir+dv/unit/common
-f rtl/lib.f
-f dv/unit/common/sram_models.f
dv/unit/lib_ram_sp_macro/tb_lib_ram_sp_macro.sv
