// rsf_rob hooked to its port bundle
module rob_harness (
    rob_if bus
);

  rsf_rob dut (
      .clk               (bus.clk),
      .rst_n             (bus.rst_n),
      .csr_enable        (bus.csr_enable),
      .csr_gap_timeout   (bus.csr_gap_timeout),
      .csr_sched_part    (bus.csr_sched_part),
      .csr_delay         (bus.csr_delay),
      .cal_time          (bus.cal_time),
      .cal_locked        (bus.cal_locked),
      .spr_rx_valid      (bus.spr_rx_valid),
      .spr_rx_plane      (bus.spr_rx_plane),
      .spr_rx_hdr        (bus.spr_rx_hdr),
      .spr_rx_data       (bus.spr_rx_data),
      .crd_win_limit     (bus.crd_win_limit),
      .crd_win_synced    (bus.crd_win_synced),
      .crd_win_src_next  (bus.crd_win_src_next),
      .crd_win_sync_valid(bus.crd_win_sync_valid),
      .crd_win_sync_win  (bus.crd_win_sync_win),
      .crd_win_sync_seq  (bus.crd_win_sync_seq),
      .rsm_rel_ready     (bus.rsm_rel_ready),
      .rsm_rd_valid      (bus.rsm_rd_valid),
      .rsm_rd_addr       (bus.rsm_rd_addr),
      .rsm_free_valid    (bus.rsm_free_valid),
      .rsm_free_addr     (bus.rsm_free_addr),
      .rsm_free_win      (bus.rsm_free_win),
      .sm_kill           (bus.sm_kill),
      .sm_latent         (bus.sm_latent),
      .sm_tv_req         (bus.sm_tv_req),
      .rob_rx_ready      (bus.rob_rx_ready),
      .rob_win_freed     (bus.rob_win_freed),
      .rob_rel_valid     (bus.rob_rel_valid),
      .rob_rel_win       (bus.rob_rel_win),
      .rob_rel_addr      (bus.rob_rel_addr),
      .rob_rel_sop       (bus.rob_rel_sop),
      .rob_rel_eop       (bus.rob_rel_eop),
      .rob_rel_size      (bus.rob_rel_size),
      .rob_rel_null      (bus.rob_rel_null),
      .rob_rel_sched     (bus.rob_rel_sched),
      .rob_rel_flush     (bus.rob_rel_flush),
      .rob_rd_ready      (bus.rob_rd_ready),
      .rob_rd_valid      (bus.rob_rd_valid),
      .rob_rd_data       (bus.rob_rd_data),
      .rob_rd_uncorr     (bus.rob_rd_uncorr),
      .rob_drop_evt      (bus.rob_drop_evt),
      .rob_ecc_corr_evt  (bus.rob_ecc_corr_evt),
      .rob_chk           (bus.rob_chk)
  );

endmodule
