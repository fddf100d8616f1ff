+incdir+dv/tb/unit
-f rtl/lib.f
rtl/csr/rsf_csr_cnt.v
rtl/csr/rsf_csr_irq.v
rtl/csr/rsf_csr_cfg.v
rtl/csr/rsf_csr.v
dv/sva/rsf_csr_sva.sv
dv/unit/csr_regs/tb_csr_regs.sv
