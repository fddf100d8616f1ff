[options]
mode bmc
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang rsf_preg.v rsf_rob_lowest.v rsf_rob_free.v rob_free_own.sv --top rob_free_own
prep -top rob_free_own

[files]
rtl/lib/rsf_preg.v
rtl/rob/rsf_rob_lowest.v
rtl/rob/rsf_rob_free.v
dv/formal/rob_free_own.sv
