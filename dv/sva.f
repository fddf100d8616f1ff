-f dv/sva/lib_sva.f
dv/sva/rsf_axis_sva.sv
dv/sva/rsf_apb_sva.sv
dv/sva/rsf_top_bind.sv
dv/sva/rsf_rob_sva.sv
dv/sva/rsf_rob_rel_sva.sv
dv/sva/rsf_rsm_sva.sv
dv/sva/rsf_cal_sva.sv
dv/sva/rsf_csr_sva.sv
dv/sva/rsf_sm_sva.sv
dv/sva/rsf_crd_sva.sv
dv/sva/rsf_crd_src_arb_sva.sv
dv/sva/rsf_ing_sva.sv
dv/sva/rsf_spr_sva.sv
dv/sva/rsf_rob_free_formal_sva.sv
