+incdir+rtl/include
-f rtl/lib.f

// ing
rtl/ing/rsf_ing.v
rtl/ing/rsf_ing_flush.v
rtl/ing/rsf_ing_link.v
rtl/ing/rsf_ing_pop.v
rtl/ing/rsf_ing_rx.v
rtl/ing/rsf_ing_voq.v

// spr
rtl/spr/rsf_spr.v
rtl/spr/rsf_spr_health.v
rtl/spr/rsf_spr_pick.v
rtl/spr/rsf_spr_credit.v
rtl/spr/rsf_spr_rx.v
rtl/spr/rsf_spr_sel.v
rtl/spr/rsf_spr_close.v
rtl/spr/rsf_spr_mode.v
rtl/spr/rsf_spr_tx.v

// crd
rtl/crd/rsf_crd.v
rtl/crd/rsf_crd_ctl.v
rtl/crd/rsf_crd_feed.v
rtl/crd/rsf_crd_dst.v
rtl/crd/rsf_crd_dst_arb.v
rtl/crd/rsf_crd_dst_out.v
rtl/crd/rsf_crd_dst_word.v
rtl/crd/rsf_crd_grant.v
rtl/crd/rsf_crd_lanes.v
rtl/crd/rsf_crd_msg.v
rtl/crd/rsf_crd_rx.v
rtl/crd/rsf_crd_sched.v
rtl/crd/rsf_crd_space.v
rtl/crd/rsf_crd_src.v
rtl/crd/rsf_crd_src_arb.v
rtl/crd/rsf_crd_src_flow.v
rtl/crd/rsf_crd_src_out.v
rtl/crd/rsf_crd_table.v

// cal
rtl/cal/rsf_cal_table.v
rtl/cal/rsf_cal.v

// rob
rtl/rob/rsf_rob.v
rtl/rob/rsf_rob_flush.v
rtl/rob/rsf_rob_free.v
rtl/rob/rsf_rob_tab.v
rtl/rob/rsf_rob_ocode.v
rtl/rob/rsf_rob_loss.v
rtl/rob/rsf_rob_wpipe.v
rtl/rob/rsf_rob_rel.v
rtl/rob/rsf_rob_lowest.v
rtl/rob/rsf_rob_mem.v
rtl/rob/rsf_rob_out.v
rtl/rob/rsf_rob_in.v
rtl/rob/rsf_rob_write.v
rtl/rob/rsf_rob_wnext.v
rtl/rob/rsf_rob_wread.v

// rsm
rtl/rsm/rsf_rsm.v
rtl/rsm/rsf_rsm_check.v
rtl/rsm/rsf_rsm_fetch.v
rtl/rsm/rsf_rsm_out.v
rtl/rsm/rsf_rsm_queue.v
rtl/rsm/rsf_rsm_sched.v
rtl/rsm/rsf_rsm_stream.v

// sm
rtl/sm/rsf_sm.v

// csr
rtl/csr/rsf_csr_cnt.v
rtl/csr/rsf_csr_irq.v
rtl/csr/rsf_csr_cfg.v
rtl/csr/rsf_csr.v

// top
rtl/top/rsf_top.v
