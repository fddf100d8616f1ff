[options]
mode prove

[engines]
smtbmc bitwuzla

[script]
read_slang rsf_preg.v rsf_rr_arb.v rr_arb_fair.sv --top rr_arb_fair
prep -top rr_arb_fair

[files]
rtl/lib/rsf_preg.v
rtl/lib/rsf_rr_arb.v
dv/formal/rr_arb_fair.sv
