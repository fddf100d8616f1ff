dv/sva/rsf_fifo_sva.sv
dv/sva/rsf_ram_2p_sva.sv
dv/sva/rsf_rr_arb_sva.sv
dv/sva/rsf_seqcmp_chk_sva.sv
dv/sva/rsf_secded_sva.sv
dv/sva/rsf_lib_bind.sv
