+incdir+dv/tb/unit
-f rtl/lib.f
-f dv/sva/lib_sva.f
rtl/rsm/rsf_rsm.v
rtl/rsm/rsf_rsm_check.v
rtl/rsm/rsf_rsm_fetch.v
rtl/rsm/rsf_rsm_out.v
rtl/rsm/rsf_rsm_queue.v
rtl/rsm/rsf_rsm_sched.v
rtl/rsm/rsf_rsm_stream.v
dv/sva/rsf_rsm_sva.sv
dv/unit/rsm_fail_silent_valid/tb_rsm_fail_silent_valid.sv
