[options]
mode prove

[engines]
abc pdr

[script]
read_slang rsf_preg.v rsf_tv_seq.v rsf_seqcmp_chk.v seqcmp_order.sv --top seqcmp_order
prep -top seqcmp_order

[files]
rtl/lib/rsf_preg.v
rtl/lib/rsf_tv_seq.v
rtl/lib/rsf_seqcmp_chk.v
dv/formal/seqcmp_order.sv
