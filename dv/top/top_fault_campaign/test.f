-f rtl/rsf.f
+incdir+dv/top/top_fault_campaign
dv/top/top_fault_campaign/rsf_preg_census.sv
dv/top/top_fault_campaign/tb_top_fault_campaign.sv
