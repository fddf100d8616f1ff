[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -I . rsf_secded_enc.v rsf_secded_dec.v secded_code.sv --top secded_code
prep -top secded_code

[files]
rtl/include/rsf_secded_h.vh
rtl/lib/rsf_secded_enc.v
rtl/lib/rsf_secded_dec.v
dv/formal/secded_code.sv
