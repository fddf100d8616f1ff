+incdir+dv/tb/unit
-f rtl/lib.f
rtl/csr/rsf_csr_cnt.v
rtl/csr/rsf_csr_irq.v
rtl/csr/rsf_csr_cfg.v
rtl/csr/rsf_csr.v
rtl/cal/rsf_cal_table.v
rtl/cal/rsf_cal.v
dv/sva/rsf_csr_sva.sv
dv/sva/rsf_cal_sva.sv
dv/unit/csr_cal_collisions/tb_csr_cal_collisions.sv
