-f rtl/lib.f
rtl/rob/rsf_rob_rel.v
dv/unit/rob_rel/tb_rob_rel.sv
