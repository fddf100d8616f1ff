[options]
mode prove

[engines]
abc pdr

[script]
read_slang rsf_preg.v rsf_fifo.v fifo_order.sv --top fifo_order
prep -top fifo_order

[files]
rtl/lib/rsf_preg.v
rtl/lib/rsf_fifo.v
dv/formal/fifo_order.sv
