// rsf_crd hooked to its port bundle
module crd_harness (
    crd_if bus
);

  rsf_crd dut (
      .clk                 (bus.clk),
      .rst_n               (bus.rst_n),
      .csr_enable          (bus.csr_enable),
      .csr_ep_id           (bus.csr_ep_id),
      .csr_ep_count        (bus.csr_ep_count),
      .csr_peer_en         (bus.csr_peer_en),
      .csr_class_mode      (bus.csr_class_mode),
      .csr_refresh         (bus.csr_refresh),
      .csr_quiet           (bus.csr_quiet),
      .csr_quantum         (bus.csr_quantum),
      .csr_drain_rate      (bus.csr_drain_rate),
      .csr_sched_part      (bus.csr_sched_part),
      .ing_voq_cells       (bus.ing_voq_cells),
      .ing_voq_head_len    (bus.ing_voq_head_len),
      .spr_sent_valid      (bus.spr_sent_valid),
      .spr_sent_voq        (bus.spr_sent_voq),
      .spr_ctl_ready       (bus.spr_ctl_ready),
      .spr_ctl_rx_valid    (bus.spr_ctl_rx_valid),
      .spr_ctl_rx_src      (bus.spr_ctl_rx_src),
      .spr_ctl_rx_seq      (bus.spr_ctl_rx_seq),
      .spr_ctl_rx_payload  (bus.spr_ctl_rx_payload),
      .spr_plane_active    (bus.spr_plane_active),
      .rob_win_freed       (bus.rob_win_freed),
      .crd_voq_elig        (bus.crd_voq_elig),
      .crd_voq_next_seq    (bus.crd_voq_next_seq),
      .crd_quiet           (bus.crd_quiet),
      .crd_ctl_valid       (bus.crd_ctl_valid),
      .crd_ctl_peer        (bus.crd_ctl_peer),
      .crd_ctl_plane_mask  (bus.crd_ctl_plane_mask),
      .crd_ctl_payload     (bus.crd_ctl_payload),
      .crd_win_limit       (bus.crd_win_limit),
      .crd_win_synced      (bus.crd_win_synced),
      .crd_win_src_next    (bus.crd_win_src_next),
      .crd_win_sync_valid  (bus.crd_win_sync_valid),
      .crd_win_sync_win    (bus.crd_win_sync_win),
      .crd_win_sync_seq    (bus.crd_win_sync_seq),
      .crd_drop_evt        (bus.crd_drop_evt),
      .crd_resync_evt      (bus.crd_resync_evt),
      .crd_peer_restart_evt(bus.crd_peer_restart_evt),
      .crd_chk             (bus.crd_chk),
      .sm_kill             (bus.sm_kill),
      .sm_latent           (bus.sm_latent),
      .sm_tv_req           (bus.sm_tv_req)
  );

endmodule
