// Shared top-level testbench, the test is chosen with +test=<name>

module tb_top;
  rsf_tb_harness h ();
  tb_sched_env env ();
  rsf_tb_cover u_cover ();

  // tests
  tb_top_changes u_top_changes ();
  tb_top_dead_peer u_top_dead_peer ();
  tb_top_ep_reset u_top_ep_reset ();
  tb_top_flap_incast u_top_flap_incast ();
  tb_top_hdr_corrupt u_top_hdr_corrupt ();
  tb_top_incast u_top_incast ();
  tb_top_latent u_top_latent ();
  tb_top_link_kill u_top_link_kill ();
  tb_top_link_loss u_top_link_loss ();
  tb_top_lost_ctrl u_top_lost_ctrl ();
  tb_top_peer_reset u_top_peer_reset ();
  tb_top_plane_kill u_top_plane_kill ();
  tb_top_plane_revive u_top_plane_revive ();
  tb_top_ram_fault u_top_ram_fault ();
  tb_top_random u_top_random ();
  tb_top_regs u_top_regs ();
  tb_top_review1 u_top_review1 ();
  tb_top_sched_plane_loss u_top_sched_plane_loss ();
  tb_top_sched_backpressure u_top_sched_backpressure ();
  tb_top_sched_dchange u_top_sched_dchange ();
  tb_top_sched_exact_256 u_top_sched_exact_256 ();
  tb_top_sched_exact_4096 u_top_sched_exact_4096 ();
  tb_top_sched_interleave u_top_sched_interleave ();
  tb_top_sched_mode u_top_sched_mode ();
  tb_top_sched_overload u_top_sched_overload ();
  tb_top_sched_pulse u_top_sched_pulse ();
  tb_top_sched_swap u_top_sched_swap ();
  tb_top_sched_unlocked u_top_sched_unlocked ();
  tb_top_seq_wrap u_top_seq_wrap ();
  tb_top_smoke u_top_smoke ();
  tb_top_split_dying u_top_split_dying ();
  tb_top_sync_drain u_top_sync_drain ();
  tb_top_throughput u_top_throughput ();
  tb_top_two_planes u_top_two_planes ();

  tb_top_ing_bad_packets u_top_ing_bad_packets ();
  tb_top_plane_link_credit_restart u_top_plane_link_credit_restart ();
  tb_top_plane_oneway_sched_keepalive u_top_plane_oneway_sched_keepalive ();
  tb_top_plane_rx_filter u_top_plane_rx_filter ();
  tb_top_sched_plane_down u_top_sched_plane_down ();

  tb_top_late_pulses u_top_late_pulses ();
  tb_top_mask_slow_plane u_top_mask_slow_plane ();
  tb_top_armed_load_grid u_top_armed_load_grid ();
  tb_top_fail_silent_valid u_top_fail_silent_valid ();
  tb_top_link_credit_sweep u_top_link_credit_sweep ();
  tb_top_sched_stamp_wrap u_top_sched_stamp_wrap ();
  tb_top_sched_behind_full u_top_sched_behind_full ();
  tb_top_sched_late_count u_top_sched_late_count ();

  // An unknown test name would otherwise idle until the watchdog
  initial begin
    string chosen;
    bit known;
    if (!$value$plusargs("test=%s", chosen)) $fatal(1, "no +test=<name> given");
    known = 0;
    known |= (chosen == "top_changes");
    known |= (chosen == "top_dead_peer");
    known |= (chosen == "top_ep_reset");
    known |= (chosen == "top_flap_incast");
    known |= (chosen == "top_hdr_corrupt");
    known |= (chosen == "top_incast");
    known |= (chosen == "top_latent");
    known |= (chosen == "top_link_kill");
    known |= (chosen == "top_link_loss");
    known |= (chosen == "top_lost_ctrl");
    known |= (chosen == "top_peer_reset");
    known |= (chosen == "top_plane_kill");
    known |= (chosen == "top_plane_revive");
    known |= (chosen == "top_ram_fault");
    known |= (chosen == "top_random");
    known |= (chosen == "top_regs");
    known |= (chosen == "top_review1");
    known |= (chosen == "top_sched_plane_loss");
    known |= (chosen == "top_sched_backpressure");
    known |= (chosen == "top_sched_dchange");
    known |= (chosen == "top_sched_exact_256");
    known |= (chosen == "top_sched_exact_4096");
    known |= (chosen == "top_sched_interleave");
    known |= (chosen == "top_sched_mode");
    known |= (chosen == "top_sched_overload");
    known |= (chosen == "top_sched_pulse");
    known |= (chosen == "top_sched_swap");
    known |= (chosen == "top_sched_unlocked");
    known |= (chosen == "top_seq_wrap");
    known |= (chosen == "top_smoke");
    known |= (chosen == "top_split_dying");
    known |= (chosen == "top_sync_drain");
    known |= (chosen == "top_throughput");
    known |= (chosen == "top_two_planes");
    known |= (chosen == "top_ing_bad_packets");
    known |= (chosen == "top_plane_link_credit_restart");
    known |= (chosen == "top_plane_oneway_sched_keepalive");
    known |= (chosen == "top_plane_rx_filter");
    known |= (chosen == "top_sched_plane_down");
    known |= (chosen == "top_late_pulses");
    known |= (chosen == "top_mask_slow_plane");
    known |= (chosen == "top_armed_load_grid");
    known |= (chosen == "top_fail_silent_valid");
    known |= (chosen == "top_link_credit_sweep");
    known |= (chosen == "top_sched_stamp_wrap");
    known |= (chosen == "top_sched_behind_full");
    known |= (chosen == "top_sched_late_count");
    if (!known) $fatal(1, "unknown test %s", chosen);
  end
endmodule
