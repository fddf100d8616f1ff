// Credit protocol for both roles.
// The source pipeline keeps one word per flow in a table and answers packet
// go requests from spr. The destination pipeline keeps one word per window,
// applies frees and syncs with rob and runs the grant visits that the
// scheduler picks from its active lists. The message block carries both
// directions in one control cell per peer, and rsf_crd_ctl holds the
// endpoint quiet after enable while it announces its restart.
module rsf_crd (
    clk,
    rst_n,
    csr_enable,
    csr_ep_id,
    csr_ep_count,
    csr_peer_en,
    csr_class_mode,
    csr_refresh,
    csr_quiet,
    csr_quantum,
    csr_drain_rate,
    csr_sched_part,
    ing_voq_upd_valid,
    ing_voq_upd_voq,
    ing_voq_upd_cells,
    ing_voq_upd_head_len,
    ing_voq_upd_head_sched,
    ing_voq_upd_head_new,
    ing_voq_upd_next_len,
    ing_voq_upd_flush_sop,
    ing_voq_nonempty,
    ing_voq_sched,
    crd_upd_ready,
    spr_go_valid,
    spr_go_voq,
    crd_go_done,
    crd_go_ok,
    crd_go_seq,
    crd_go_len,
    crd_voq_elig,
    crd_voq_more,
    crd_voq_flush_wait,
    spr_ctl_ready,
    spr_ctl_rx_valid,
    spr_ctl_rx_src,
    spr_ctl_rx_seq,
    spr_ctl_rx_payload,
    spr_plane_rx_mask,
    spr_plane_active,
    spr_tx_credit_wait,
    crd_quiet,
    crd_ctl_valid,
    crd_ctl_peer,
    crd_ctl_plane_mask,
    crd_ctl_refresh,
    crd_ctl_payload,
    crd_peer_upd_valid,
    crd_peer_upd_peer,
    crd_peer_upd_rx_mask,
    crd_peer_upd_tx_mask,
    crd_peer_upd_restart,
    crd_peer_upd_echoed,
    crd_peer_upd_open,
    crd_peer_lost,
    crd_win_upd_valid,
    crd_win_upd_win,
    crd_win_upd_limit,
    crd_win_upd_src_next,
    crd_win_upd_synced,
    crd_sync_valid,
    crd_sync_win,
    crd_sync_seq,
    crd_sync_epoch,
    rob_sync_ack_valid,
    rob_sync_ack_win,
    rob_free_valid,
    rob_free_win,
    rob_free_seq,
    rob_free_epoch,
    rob_drain_cells,
    crd_drop_evt,
    crd_resync_evt,
    crd_peer_restart_evt,
    crd_chk,
    sm_kill,
    sm_latent,
    sm_tv_req
);

  // The shared include files hold constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  `include "rsf_cell.vh"
  `include "rsf_drop.vh"
  `include "rsf_fsm_codes.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer GntW = 2 + RSF_EPOCH_W + RSF_SEQ_W;
  localparam integer ReqW = 2 + RSF_EPOCH_W + 3 * RSF_SEQ_W;
  localparam integer GrantW = 7;

  input wire clk;
  input wire rst_n;
  input wire csr_enable;
  input wire [RSF_EP_W-1:0] csr_ep_id;
  input wire [RSF_EPCNT_W-1:0] csr_ep_count;
  input wire [RSF_NUM_EP-1:0] csr_peer_en;
  input wire [RSF_NUM_CLASSES*RSF_MODE_W-1:0] csr_class_mode;
  input wire [RSF_TMO_W-1:0] csr_refresh;
  input wire [RSF_TMO_W-1:0] csr_quiet;
  input wire [RSF_NUM_CLASSES*RSF_QUANTUM_W-1:0] csr_quantum;
  input wire [RSF_TMO_W-1:0] csr_drain_rate;
  input wire [RSF_PART_W-1:0] csr_sched_part;
  input wire ing_voq_upd_valid;
  input wire [RSF_VOQ_W-1:0] ing_voq_upd_voq;
  input wire [RSF_VOQ_CNT_W-1:0] ing_voq_upd_cells;
  input wire [RSF_SIZE_W-1:0] ing_voq_upd_head_len;
  input wire ing_voq_upd_head_sched;
  input wire ing_voq_upd_head_new;
  input wire [RSF_SIZE_W-1:0] ing_voq_upd_next_len;
  input wire ing_voq_upd_flush_sop;
  input wire [RSF_NUM_VOQ-1:0] ing_voq_nonempty;
  input wire [RSF_NUM_VOQ-1:0] ing_voq_sched;
  output wire crd_upd_ready;
  input wire spr_go_valid;
  input wire [RSF_VOQ_W-1:0] spr_go_voq;
  output wire crd_go_done;
  output wire crd_go_ok;
  output wire [RSF_SEQ_W-1:0] crd_go_seq;
  output wire [RSF_SIZE_W-1:0] crd_go_len;
  output wire [RSF_NUM_VOQ-1:0] crd_voq_elig;
  output wire [RSF_NUM_VOQ-1:0] crd_voq_more;
  output wire [RSF_NUM_VOQ-1:0] crd_voq_flush_wait;
  input wire spr_ctl_ready;
  input wire spr_ctl_rx_valid;
  input wire [RSF_EP_W-1:0] spr_ctl_rx_src;
  input wire [RSF_SEQ_W-1:0] spr_ctl_rx_seq;
  input wire [RSF_CTL_BODY_W-1:0] spr_ctl_rx_payload;
  input wire [RSF_NUM_PLANES-1:0] spr_plane_rx_mask;
  input wire [RSF_NUM_PLANES-1:0] spr_plane_active;
  input wire [RSF_NUM_PLANES-1:0] spr_tx_credit_wait;
  output wire crd_quiet;
  output wire crd_ctl_valid;
  output wire [RSF_EP_W-1:0] crd_ctl_peer;
  output wire [RSF_NUM_PLANES-1:0] crd_ctl_plane_mask;
  output wire crd_ctl_refresh;
  output wire [RSF_CTL_BODY_W-1:0] crd_ctl_payload;
  output wire crd_peer_upd_valid;
  output wire [RSF_EP_W-1:0] crd_peer_upd_peer;
  output wire [RSF_NUM_PLANES-1:0] crd_peer_upd_rx_mask;
  output wire [RSF_NUM_PLANES-1:0] crd_peer_upd_tx_mask;
  output wire crd_peer_upd_restart;
  output wire crd_peer_upd_echoed;
  output wire [RSF_NUM_PLANES-1:0] crd_peer_upd_open;
  output wire [RSF_NUM_EP-1:0] crd_peer_lost;
  output wire crd_win_upd_valid;
  output wire [RSF_WIN_W-1:0] crd_win_upd_win;
  output wire [RSF_SEQ_W-1:0] crd_win_upd_limit;
  output wire [RSF_SEQ_W-1:0] crd_win_upd_src_next;
  output wire crd_win_upd_synced;
  output wire crd_sync_valid;
  output wire [RSF_WIN_W-1:0] crd_sync_win;
  output wire [RSF_SEQ_W-1:0] crd_sync_seq;
  output wire [RSF_EPOCH_W-1:0] crd_sync_epoch;
  input wire rob_sync_ack_valid;
  input wire [RSF_WIN_W-1:0] rob_sync_ack_win;
  input wire rob_free_valid;
  input wire [RSF_WIN_W-1:0] rob_free_win;
  input wire [RSF_SEQ_W-1:0] rob_free_seq;
  input wire [RSF_EPOCH_W-1:0] rob_free_epoch;
  input wire [RSF_HELD_W-1:0] rob_drain_cells;
  output wire [RSF_CRD_NDROP-1:0] crd_drop_evt;
  output wire crd_resync_evt;
  output wire crd_peer_restart_evt;
  output wire [RSF_CHK_W-1:0] crd_chk;
  input wire sm_kill;
  input wire sm_latent;
  input wire sm_tv_req;

  // Endpoint state
  wire                            run;
  wire                            quiet;
  wire                            clear;

  // Message block to the pipelines
  wire [            RSF_EP_W-1:0] lane_peer;
  wire                            src_lane_valid;
  wire [RSF_NUM_CLASSES*GntW-1:0] src_lane_bits;
  wire                            src_lane_done;
  wire                            dst_lane_valid;
  wire [RSF_NUM_CLASSES*ReqW-1:0] dst_lane_bits;
  wire                            dst_lane_done;
  wire [          RSF_NUM_EP-1:0] unsync_mask;
  wire [          RSF_NUM_EP-1:0] flow_unsync_mask;
  wire [          RSF_NUM_EP-1:0] forget_mask;
  wire                            src_trigger_valid;
  wire [            RSF_EP_W-1:0] src_trigger_peer;
  wire                            dst_trigger_valid;
  wire [            RSF_EP_W-1:0] dst_trigger_peer;
  wire                            tx_rd_en;
  wire [           RSF_VOQ_W-1:0] tx_rd_addr;
  wire [                ReqW-1:0] src_tx_data;
  wire [                GntW-1:0] dst_tx_data;

  // Scheduler
  wire                            pick_valid;
  wire [           RSF_WIN_W-1:0] pick_win;
  wire                            pick_cont;
  wire                            pick_take;
  wire                            push_valid;
  wire [           RSF_WIN_W-1:0] push_win;
  wire                            push_keep;
  wire                            push_visit;
  wire                            visit_done;
  wire [           RSF_WIN_W-1:0] visit_win;
  wire                            turn_free;
  wire                            visit_gc;
  wire                            visit_blocked;
  wire [              GrantW-1:0] grant_cells;
  wire                            completion;
  wire                            starve_see;
  wire [              GrantW-1:0] tokens;
  wire                            reclaim_fire;
  wire                            reclaim_all;

  // Checkers and bound-checker taps
  wire                            src_parity_err;
  wire                            src_tvec_err;
  wire                            src_ecc1_err;
  wire                            src_ecc2_err;
  wire                            dst_parity_err;
  wire                            dst_tvec_err;
  wire                            dst_ecc1_err;
  wire                            dst_ecc2_err;
  wire                            sched_parity_err;
  wire                            msg_parity_err;
  wire                            msg_tvec_err;
  wire                            msg_fsm_err;
  wire                            stale_evt;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                            ing_overflow;
  wire                            rx_overflow;
  wire                            list_overflow;
  wire                            free_overflow;
  wire [           RSF_WIN_W-1:0] unused_ack_win;
  wire [         RSF_NUM_VOQ-1:0] unused_voq_sched;
  /* verilator lint_on UNUSEDSIGNAL */

  // rob answers the single outstanding sync, so the window it names is known.
  assign unused_ack_win   = rob_sync_ack_win;
  assign unused_voq_sched = ing_voq_sched;

  rsf_crd_ctl u_ctl (
      .clk             (clk),
      .rst_n           (rst_n),
      .lat             (sm_latent),
      .csr_enable      (csr_enable),
      .csr_quiet       (csr_quiet),
      .spr_plane_active(spr_plane_active),
      .run             (run),
      .quiet           (quiet),
      .clear           (clear),
      .crd_quiet       (crd_quiet),
      .src_parity_err  (src_parity_err),
      .src_tvec_err    (src_tvec_err),
      .src_ecc1_err    (src_ecc1_err),
      .src_ecc2_err    (src_ecc2_err),
      .dst_parity_err  (dst_parity_err),
      .dst_tvec_err    (dst_tvec_err),
      .dst_ecc1_err    (dst_ecc1_err),
      .dst_ecc2_err    (dst_ecc2_err),
      .sched_parity_err(sched_parity_err),
      .msg_parity_err  (msg_parity_err),
      .msg_tvec_err    (msg_tvec_err),
      .msg_fsm_err     (msg_fsm_err),
      .crd_chk         (crd_chk)
  );

  rsf_crd_src u_src (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .lat                   (sm_latent),
      .tv_req                (sm_tv_req),
      .run                   (run),
      .clear                 (clear),
      .csr_class_mode        (csr_class_mode),
      .csr_ep_count          (csr_ep_count),
      .csr_peer_en           (csr_peer_en),
      .ing_voq_upd_valid     (ing_voq_upd_valid),
      .ing_voq_upd_voq       (ing_voq_upd_voq),
      .ing_voq_upd_cells     (ing_voq_upd_cells),
      .ing_voq_upd_head_len  (ing_voq_upd_head_len),
      .ing_voq_upd_head_sched(ing_voq_upd_head_sched),
      .ing_voq_upd_head_new  (ing_voq_upd_head_new),
      .ing_voq_upd_next_len  (ing_voq_upd_next_len),
      .ing_voq_upd_flush_sop (ing_voq_upd_flush_sop),
      .ing_voq_nonempty      (ing_voq_nonempty),
      .spr_go_valid          (spr_go_valid),
      .spr_go_voq            (spr_go_voq),
      .crd_go_done           (crd_go_done),
      .crd_go_ok             (crd_go_ok),
      .crd_go_seq            (crd_go_seq),
      .crd_go_len            (crd_go_len),
      .crd_voq_elig          (crd_voq_elig),
      .crd_voq_more          (crd_voq_more),
      .crd_voq_flush_wait    (crd_voq_flush_wait),
      .lane_valid            (src_lane_valid),
      .lane_peer             (lane_peer),
      .lane_bits             (src_lane_bits),
      .lane_done             (src_lane_done),
      .unsync_mask           (flow_unsync_mask),
      .tx_rd_en              (tx_rd_en),
      .tx_rd_addr            (tx_rd_addr),
      .tx_rd_data            (src_tx_data),
      .trigger_valid         (src_trigger_valid),
      .trigger_peer          (src_trigger_peer),
      .ing_overflow          (ing_overflow),
      .upd_ready             (crd_upd_ready),
      .parity_err            (src_parity_err),
      .tvec_err              (src_tvec_err),
      .ecc1_err              (src_ecc1_err),
      .ecc2_err              (src_ecc2_err)
  );

  rsf_crd_dst u_dst (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lat                 (sm_latent),
      .tv_req              (sm_tv_req),
      .run                 (run),
      .clear               (clear),
      .csr_class_mode      (csr_class_mode),
      .csr_quantum         (csr_quantum),
      .csr_sched_part      (csr_sched_part),
      .rob_free_valid      (rob_free_valid),
      .rob_free_win        (rob_free_win),
      .rob_free_seq        (rob_free_seq),
      .rob_free_epoch      (rob_free_epoch),
      .rob_drain_cells     (rob_drain_cells),
      .rob_sync_ack_valid  (rob_sync_ack_valid),
      .lane_valid          (dst_lane_valid),
      .lane_peer           (lane_peer),
      .lane_bits           (dst_lane_bits),
      .lane_done           (dst_lane_done),
      .unsync_mask         (unsync_mask),
      .forget_mask         (forget_mask),
      .pick_valid          (pick_valid),
      .pick_win            (pick_win),
      .pick_cont           (pick_cont),
      .pick_take           (pick_take),
      .push_valid          (push_valid),
      .push_win            (push_win),
      .push_keep           (push_keep),
      .push_visit          (push_visit),
      .visit_done          (visit_done),
      .visit_win           (visit_win),
      .visit_gc            (visit_gc),
      .turn_free           (turn_free),
      .visit_blocked       (visit_blocked),
      .grant_cells         (grant_cells),
      .completion          (completion),
      .starve_see          (starve_see),
      .tokens              (tokens),
      .reclaim_fire        (reclaim_fire),
      .reclaim_all         (reclaim_all),
      .tx_rd_en            (tx_rd_en),
      .tx_rd_addr          (tx_rd_addr),
      .tx_rd_data          (dst_tx_data),
      .trigger_valid       (dst_trigger_valid),
      .trigger_peer        (dst_trigger_peer),
      .crd_win_upd_valid   (crd_win_upd_valid),
      .crd_win_upd_win     (crd_win_upd_win),
      .crd_win_upd_limit   (crd_win_upd_limit),
      .crd_win_upd_src_next(crd_win_upd_src_next),
      .crd_win_upd_synced  (crd_win_upd_synced),
      .crd_sync_valid      (crd_sync_valid),
      .crd_sync_win        (crd_sync_win),
      .crd_sync_seq        (crd_sync_seq),
      .crd_sync_epoch      (crd_sync_epoch),
      .resync_evt          (crd_resync_evt),
      .free_overflow       (free_overflow),
      .parity_err          (dst_parity_err),
      .tvec_err            (dst_tvec_err),
      .ecc1_err            (dst_ecc1_err),
      .ecc2_err            (dst_ecc2_err)
  );

  rsf_crd_sched u_sched (
      .clk           (clk),
      .rst_n         (rst_n),
      .lat           (sm_latent),
      .active        (run),
      .clear         (clear),
      .csr_class_mode(csr_class_mode),
      .csr_drain_rate(csr_drain_rate),
      .csr_refresh   (csr_refresh),
      .push_valid    (push_valid),
      .push_win      (push_win),
      .push_keep     (push_keep),
      .push_visit    (push_visit),
      .pick_valid    (pick_valid),
      .pick_win      (pick_win),
      .pick_cont     (pick_cont),
      .pick_take     (pick_take),
      .visit_done    (visit_done),
      .visit_win     (visit_win),
      .visit_gc      (visit_gc),
      .turn_free     (turn_free),
      .visit_blocked (visit_blocked),
      .grant_cells   (grant_cells),
      .completion    (completion),
      .starve_see    (starve_see),
      .tokens        (tokens),
      .reclaim_fire  (reclaim_fire),
      .reclaim_all   (reclaim_all),
      .list_overflow (list_overflow),
      .parity_err    (sched_parity_err)
  );

  rsf_crd_msg u_msg (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lat                 (sm_latent),
      .tv_req              (sm_tv_req),
      .run                 (run),
      .quiet               (quiet),
      .clear               (clear),
      .sm_kill             (sm_kill),
      .csr_ep_id           (csr_ep_id),
      .csr_ep_count        (csr_ep_count),
      .csr_peer_en         (csr_peer_en),
      .csr_refresh         (csr_refresh),
      .csr_quiet           (csr_quiet),
      .spr_plane_rx_mask   (spr_plane_rx_mask),
      .spr_plane_active    (spr_plane_active),
      .spr_tx_credit_wait  (spr_tx_credit_wait),
      .spr_ctl_rx_valid    (spr_ctl_rx_valid),
      .spr_ctl_rx_src      (spr_ctl_rx_src),
      .spr_ctl_rx_seq      (spr_ctl_rx_seq),
      .spr_ctl_rx_payload  (spr_ctl_rx_payload),
      .spr_ctl_ready       (spr_ctl_ready),
      .crd_ctl_valid       (crd_ctl_valid),
      .crd_ctl_peer        (crd_ctl_peer),
      .crd_ctl_plane_mask  (crd_ctl_plane_mask),
      .crd_ctl_refresh     (crd_ctl_refresh),
      .crd_ctl_payload     (crd_ctl_payload),
      .crd_peer_upd_valid  (crd_peer_upd_valid),
      .crd_peer_upd_peer   (crd_peer_upd_peer),
      .crd_peer_upd_rx_mask(crd_peer_upd_rx_mask),
      .crd_peer_upd_tx_mask(crd_peer_upd_tx_mask),
      .crd_peer_upd_restart(crd_peer_upd_restart),
      .crd_peer_upd_echoed (crd_peer_upd_echoed),
      .crd_peer_upd_open   (crd_peer_upd_open),
      .crd_peer_lost       (crd_peer_lost),
      .lane_peer           (lane_peer),
      .src_lane_valid      (src_lane_valid),
      .src_lane_bits       (src_lane_bits),
      .src_lane_done       (src_lane_done),
      .dst_lane_valid      (dst_lane_valid),
      .dst_lane_bits       (dst_lane_bits),
      .dst_lane_done       (dst_lane_done),
      .unsync_mask         (unsync_mask),
      .flow_unsync_mask    (flow_unsync_mask),
      .forget_mask         (forget_mask),
      .src_trigger_valid   (src_trigger_valid),
      .src_trigger_peer    (src_trigger_peer),
      .dst_trigger_valid   (dst_trigger_valid),
      .dst_trigger_peer    (dst_trigger_peer),
      .tx_rd_en            (tx_rd_en),
      .tx_rd_addr          (tx_rd_addr),
      .src_tx_data         (src_tx_data),
      .dst_tx_data         (dst_tx_data),
      .restart_evt         (crd_peer_restart_evt),
      .stale_evt           (stale_evt),
      .rx_overflow         (rx_overflow),
      .fsm_err             (msg_fsm_err),
      .parity_err          (msg_parity_err),
      .tvec_err            (msg_tvec_err)
  );

  assign crd_drop_evt[0] = stale_evt;

endmodule
