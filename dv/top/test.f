-f rtl/rsf.f
-f dv/sva.f
-f dv/tb/tb.f
+incdir+dv/top
dv/top/top_changes/tb_top_changes.sv
dv/top/top_dead_peer/tb_top_dead_peer.sv
dv/top/top_ep_reset/tb_top_ep_reset.sv
dv/top/top_flap_incast/tb_top_flap_incast.sv
dv/top/top_hdr_corrupt/tb_top_hdr_corrupt.sv
dv/top/top_incast/tb_top_incast.sv
dv/top/top_latent/tb_top_latent.sv
dv/top/top_link_kill/tb_top_link_kill.sv
dv/top/top_link_loss/tb_top_link_loss.sv
dv/top/top_lost_ctrl/tb_top_lost_ctrl.sv
dv/top/top_peer_reset/tb_top_peer_reset.sv
dv/top/top_plane_kill/tb_top_plane_kill.sv
dv/top/top_plane_revive/tb_top_plane_revive.sv
dv/top/top_ram_fault/tb_top_ram_fault.sv
dv/top/top_random/tb_top_random.sv
dv/top/top_regs/tb_top_regs.sv
dv/top/top_review1/tb_top_review1.sv
dv/top/top_sched_plane_loss/tb_top_sched_plane_loss.sv
dv/top/top_sched_common/tb_sched_env.sv
dv/top/top_sched_backpressure/tb_top_sched_backpressure.sv
dv/top/top_sched_dchange/tb_top_sched_dchange.sv
dv/top/top_sched_exact_256/tb_top_sched_exact_256.sv
dv/top/top_sched_exact_4096/tb_top_sched_exact_4096.sv
dv/top/top_sched_interleave/tb_top_sched_interleave.sv
dv/top/top_sched_mode/tb_top_sched_mode.sv
dv/top/top_sched_overload/tb_top_sched_overload.sv
dv/top/top_sched_pulse/tb_top_sched_pulse.sv
dv/top/top_sched_swap/tb_top_sched_swap.sv
dv/top/top_sched_unlocked/tb_top_sched_unlocked.sv
dv/top/top_seq_wrap/tb_top_seq_wrap.sv
dv/top/top_smoke/tb_top_smoke.sv
dv/top/top_split_dying/tb_top_split_dying.sv
dv/top/top_sync_drain/tb_top_sync_drain.sv
dv/top/top_throughput/tb_top_throughput.sv
dv/top/top_two_planes/tb_top_two_planes.sv
dv/top/top_ing_bad_packets/tb_top_ing_bad_packets.sv
dv/top/top_plane_link_credit_restart/tb_top_plane_link_credit_restart.sv
dv/top/top_plane_oneway_sched_keepalive/tb_top_plane_oneway_sched_keepalive.sv
dv/top/top_plane_rx_filter/tb_top_plane_rx_filter.sv
dv/top/top_sched_plane_down/tb_top_sched_plane_down.sv
dv/top/rob_late_double/tb_rob_late_double.sv
dv/top/spr_credit_restart_sweep/tb_spr_credit_restart_sweep.sv
dv/top/top_ing_disable_mid_packet/tb_top_ing_disable_mid_packet.sv
dv/top/top_spr_gc_first/tb_top_spr_gc_first.sv
dv/top/top_disable_mid_packet/tb_top_disable_mid_packet.sv
dv/top/top_flush_loss_ends/tb_top_flush_loss_ends.sv
dv/top/top_gc_before_be/tb_top_gc_before_be.sv
dv/top/top_drr_quantum/tb_top_drr_quantum.sv
dv/top/top_big_backlog/tb_top_big_backlog.sv
dv/top/top_late_pulses/tb_top_late_pulses.sv
dv/top/top_mask_slow_plane/tb_top_mask_slow_plane.sv
dv/top/top_armed_load_grid/tb_top_armed_load_grid.sv
dv/top/top_fail_silent_valid/tb_top_fail_silent_valid.sv
dv/top/top_link_credit_sweep/tb_top_link_credit_sweep.sv
dv/top/top_sched_stamp_wrap/tb_top_sched_stamp_wrap.sv
dv/top/top_sched_behind_full/tb_top_sched_behind_full.sv
dv/top/top_sched_late_count/tb_top_sched_late_count.sv
dv/top/top_restart_phase_cells/tb_top_restart_phase_cells.sv
dv/top/top_restart_old_stamps/tb_top_restart_old_stamps.sv
dv/top/top_flush_ctl_burst/tb_top_flush_ctl_burst.sv
dv/top/top_plane_join_slow/tb_top_plane_join_slow.sv
dv/top/top_plane_join_withheld/tb_top_plane_join_withheld.sv
dv/top/top_echo_before_accept/tb_top_echo_before_accept.sv
dv/top/top_ctl_flood/tb_top_ctl_flood.sv
dv/top/top_link_dead_refresh/tb_top_link_dead_refresh.sv
dv/top/top_announce_blocked_plane/tb_top_announce_blocked_plane.sv
dv/top/top_loss_go_flush/tb_top_loss_go_flush.sv
dv/top/top_flush_go_race/tb_top_flush_go_race.sv
dv/top/top_tv_period/tb_top_tv_period.sv
dv/top/top_peer_en_far/tb_top_peer_en_far.sv
dv/top/top_enable_gap/tb_top_enable_gap.sv
dv/top/top_reset_ep_count/tb_top_reset_ep_count.sv
dv/top/top_reset_peer_off/tb_top_reset_peer_off.sv
dv/tb/rsf_tb_cover.sv
dv/top/tb_top.sv
dv/top/top_rob_loss_step_back/tb_top_rob_loss_step_back.sv
dv/top/top_rob_loss_mask_close/tb_top_rob_loss_mask_close.sv
dv/top/top_peer_en_hold/tb_top_peer_en_hold.sv
