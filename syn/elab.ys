# Elaboration checks: latches, combinational loops, undriven and multiply driven nets
read_slang -f rtl/rsf.f --top rsf_top
hierarchy -check -top rsf_top
proc
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
flatten
memory -nomap
opt_clean
check -assert
scc -select
select -assert-none %
