+incdir+rtl/include
rtl/lib/rsf_preg.v
rtl/lib/rsf_sync2.v
rtl/lib/rsf_rst_sync.v
rtl/lib/rsf_secded_enc.v
rtl/lib/rsf_secded_dec.v
rtl/lib/rsf_secded_enc_w.v
rtl/lib/rsf_secded_dec_w.v
rtl/lib/rsf_crc8.v
rtl/lib/rsf_crc16.v
rtl/lib/rsf_ram_sp.v
rtl/lib/rsf_ram_2p.v
rtl/lib/rsf_fifo.v
rtl/lib/rsf_rr_arb.v
rtl/lib/rsf_tv_seq.v
rtl/lib/rsf_seqcmp_chk.v
rtl/lib/rsf_tsadd_chk.v
