+incdir+dv/unit/common
+incdir+rtl/include
dv/unit/lib_fsm_codes/tb_lib_fsm_codes.sv
