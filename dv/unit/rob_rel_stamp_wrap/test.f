-f rtl/lib.f
rtl/rob/rsf_rob_rel.v
dv/sva/rsf_rob_rel_sva.sv
dv/unit/rob_rel_stamp_wrap/tb_rob_rel_stamp_wrap.sv
