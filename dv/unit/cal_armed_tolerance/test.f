+incdir+dv/tb/unit
-f rtl/lib.f
rtl/cal/rsf_cal_table.v
rtl/cal/rsf_cal.v
dv/sva/rsf_cal_sva.sv
dv/unit/cal_armed_tolerance/tb_cal_armed_tolerance.sv
