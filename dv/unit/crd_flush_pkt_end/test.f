-f dv/tb/unit/crd.f
dv/unit/crd_flush_pkt_end/tb_crd_flush_pkt_end.sv
