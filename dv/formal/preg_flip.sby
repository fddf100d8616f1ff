[options]
mode prove

[engines]
abc pdr

[script]
read_slang rsf_preg.v preg_flip.sv --top preg_flip
prep -top preg_flip
flatten
rename -wire -suffix _flop
mutate -mode inv -module preg_flip -cell dut.value_q_flop -port Q -portbit 0 -ctrl flip_sel 4 1
mutate -mode inv -module preg_flip -cell dut.value_q_flop -port Q -portbit 1 -ctrl flip_sel 4 2
mutate -mode inv -module preg_flip -cell dut.value_q_flop -port Q -portbit 2 -ctrl flip_sel 4 3
mutate -mode inv -module preg_flip -cell dut.value_q_flop -port Q -portbit 3 -ctrl flip_sel 4 4
mutate -mode inv -module preg_flip -cell dut.value_q_flop -port Q -portbit 4 -ctrl flip_sel 4 5
mutate -mode inv -module preg_flip -cell dut.value_q_flop -port Q -portbit 5 -ctrl flip_sel 4 6
mutate -mode inv -module preg_flip -cell dut.value_q_flop -port Q -portbit 6 -ctrl flip_sel 4 7
mutate -mode inv -module preg_flip -cell dut.value_q_flop -port Q -portbit 7 -ctrl flip_sel 4 8
mutate -mode inv -module preg_flip -cell dut.parity_q_flop -port Q -portbit 0 -ctrl flip_sel 4 9
opt_clean

[files]
rtl/lib/rsf_preg.v
dv/formal/preg_flip.sv
