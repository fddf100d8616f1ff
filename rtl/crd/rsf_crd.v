// Credit protocol for both roles.
// The source side keeps per-flow sequence numbers and credit and tells spr
// which VOQs may start a packet. The destination side keeps the per-window
// limits, applies syncs towards rob and runs the grant scheduler, and the
// message block carries both directions in one control cell per peer. A small
// state machine holds the endpoint quiet after enable while it announces its
// restart.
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
    ing_voq_cells,
    ing_voq_head_len,
    spr_sent_valid,
    spr_sent_voq,
    spr_ctl_ready,
    spr_ctl_rx_valid,
    spr_ctl_rx_src,
    spr_ctl_rx_seq,
    spr_ctl_rx_payload,
    spr_plane_active,
    rob_win_freed,
    crd_voq_elig,
    crd_voq_next_seq,
    crd_quiet,
    crd_ctl_valid,
    crd_ctl_peer,
    crd_ctl_plane_mask,
    crd_ctl_payload,
    crd_win_limit,
    crd_win_synced,
    crd_win_src_next,
    crd_win_sync_valid,
    crd_win_sync_win,
    crd_win_sync_seq,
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

  localparam integer DeficitW = 10;
  localparam integer ReserveW = 10;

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
  input wire [RSF_NUM_VOQ*RSF_VOQ_CNT_W-1:0] ing_voq_cells;
  input wire [RSF_NUM_VOQ*RSF_SIZE_W-1:0] ing_voq_head_len;
  input wire spr_sent_valid;
  input wire [RSF_VOQ_W-1:0] spr_sent_voq;
  input wire spr_ctl_ready;
  input wire spr_ctl_rx_valid;
  input wire [RSF_EP_W-1:0] spr_ctl_rx_src;
  input wire [RSF_SEQ_W-1:0] spr_ctl_rx_seq;
  input wire [RSF_CTL_BODY_W-1:0] spr_ctl_rx_payload;
  input wire [RSF_NUM_PLANES-1:0] spr_plane_active;
  input wire [RSF_NUM_WIN*RSF_SEQ_W-1:0] rob_win_freed;
  output wire [RSF_NUM_VOQ-1:0] crd_voq_elig;
  output wire [RSF_NUM_VOQ*RSF_SEQ_W-1:0] crd_voq_next_seq;
  output wire crd_quiet;
  output wire crd_ctl_valid;
  output wire [RSF_EP_W-1:0] crd_ctl_peer;
  output wire [RSF_NUM_PLANES-1:0] crd_ctl_plane_mask;
  output wire [RSF_CTL_BODY_W-1:0] crd_ctl_payload;
  output wire [RSF_NUM_WIN*RSF_SEQ_W-1:0] crd_win_limit;
  output wire [RSF_NUM_WIN-1:0] crd_win_synced;
  output wire [RSF_NUM_WIN*RSF_SEQ_W-1:0] crd_win_src_next;
  output wire crd_win_sync_valid;
  output wire [RSF_WIN_W-1:0] crd_win_sync_win;
  output wire [RSF_SEQ_W-1:0] crd_win_sync_seq;
  output wire [RSF_CRD_NDROP-1:0] crd_drop_evt;
  output wire crd_resync_evt;
  output wire crd_peer_restart_evt;
  output wire [RSF_CHK_W-1:0] crd_chk;
  input wire sm_kill;
  input wire sm_latent;
  input wire sm_tv_req;


  localparam [RSF_FSM_W-1:0] StDisabled = RSF_FSM_S1;
  localparam [RSF_FSM_W-1:0] StQuiet = RSF_FSM_S2;
  localparam [RSF_FSM_W-1:0] StRun = RSF_FSM_S3;

  // Endpoint state
  wire [                  RSF_FSM_W-1:0] state_q;
  reg  [                  RSF_FSM_W-1:0] state_d;
  wire                                   state_err;
  wire [                  RSF_TMO_W-1:0] quiet_q;
  reg  [                  RSF_TMO_W-1:0] quiet_d;
  wire                                   quiet_err;
  wire                                   run;
  wire                                   quiet;
  wire                                   clear;
  reg                                    state_bad;

  // Source side
  wire [                RSF_NUM_VOQ-1:0] elig_q;
  wire [                RSF_NUM_VOQ-1:0] src_req_valid;
  wire [                RSF_NUM_VOQ-1:0] src_req_sync;
  wire [    RSF_NUM_VOQ*RSF_EPOCH_W-1:0] src_req_epoch;
  wire [      RSF_NUM_VOQ*RSF_SEQ_W-1:0] src_req_end;
  wire [                RSF_NUM_VOQ-1:0] src_trigger;
  wire                                   src_parity_err;
  wire                                   src_tvec_err;

  // Destination side
  wire [      RSF_NUM_WIN*RSF_SEQ_W-1:0] win_qend;
  wire [      RSF_NUM_WIN*RSF_SEQ_W-1:0] win_end;
  wire [      RSF_NUM_WIN*RSF_SEQ_W-1:0] win_freed;
  wire [      RSF_NUM_WIN*RSF_SEQ_W-1:0] win_sent_limit;
  wire [       RSF_NUM_WIN*DeficitW-1:0] win_deficit;
  wire [    RSF_NUM_WIN*RSF_EPOCH_W-1:0] win_epoch;
  wire [                RSF_NUM_WIN-1:0] win_resync;
  wire [                RSF_NUM_WIN-1:0] win_ready;
  wire [                RSF_NUM_WIN-1:0] win_active;
  wire [                   ReserveW-1:0] reserved;
  wire [                 RSF_NUM_EP-1:0] dst_trigger;
  wire                                   sync_valid;
  wire                                   dst_parity_err;
  wire                                   dst_tvec_err;

  // Scheduler
  wire                                   sch_we;
  wire [                  RSF_WIN_W-1:0] sch_win;
  wire [                  RSF_SEQ_W-1:0] sch_limit;
  wire [                  RSF_SEQ_W-1:0] sch_freed;
  wire [                   DeficitW-1:0] sch_deficit;
  wire                                   sch_hint;
  wire                                   sch_wait;
  wire [                   ReserveW-1:0] sch_add;
  wire [                   ReserveW-1:0] sch_release;
  wire [                 RSF_NUM_EP-1:0] sch_trigger;
  wire [                RSF_NUM_WIN-1:0] reclaim_mask;
  wire                                   sch_parity_err;
  wire                                   sch_tvec_err;

  // Messages
  wire                                   ctl_valid;
  wire                                   rx_valid;
  wire [                   RSF_EP_W-1:0] rx_peer;
  wire [            RSF_NUM_CLASSES-1:0] rx_req_valid;
  wire [            RSF_NUM_CLASSES-1:0] rx_req_sync;
  wire [RSF_NUM_CLASSES*RSF_EPOCH_W-1:0] rx_req_epoch;
  wire [  RSF_NUM_CLASSES*RSF_SEQ_W-1:0] rx_req_backlog;
  wire [  RSF_NUM_CLASSES*RSF_SEQ_W-1:0] rx_req_next;
  wire [  RSF_NUM_CLASSES*RSF_SEQ_W-1:0] rx_req_end;
  wire [            RSF_NUM_CLASSES-1:0] rx_gnt_valid;
  wire [            RSF_NUM_CLASSES-1:0] rx_gnt_resync;
  wire [RSF_NUM_CLASSES*RSF_EPOCH_W-1:0] rx_gnt_epoch;
  wire [  RSF_NUM_CLASSES*RSF_SEQ_W-1:0] rx_gnt_limit;
  wire                                   restart_valid;
  wire [                   RSF_EP_W-1:0] restart_peer;
  wire                                   sent_valid;
  wire [                   RSF_EP_W-1:0] sent_peer;
  wire [  RSF_NUM_CLASSES*RSF_SEQ_W-1:0] sent_limit;
  wire [            RSF_NUM_CLASSES-1:0] sent_resync;
  wire                                   stale_evt;
  wire                                   msg_parity_err;
  wire                                   msg_tvec_err;

  // endpoint state machine
  always @* begin
    state_d   = state_q;
    quiet_d   = quiet_q;
    state_bad = 1'b0;
    case (state_q)
      StDisabled: begin
        if (csr_enable) begin
          state_d = StQuiet;
          quiet_d = csr_quiet;
        end
      end
      StQuiet: begin
        if (!csr_enable) begin
          state_d = StDisabled;
        end else if (quiet_q == {RSF_TMO_W{1'b0}}) begin
          state_d = StRun;
        end else begin
          quiet_d = quiet_q - 1'b1;
        end
      end
      StRun: begin
        if (!csr_enable) begin
          state_d = StDisabled;
        end
      end
      default: begin
        state_bad = 1'b1;
      end
    endcase
  end

  rsf_preg #(
      .WIDTH      (RSF_FSM_W),
      .RESET_VALUE(StDisabled)
  ) u_state (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (state_d),
      .q    (state_q),
      .err  (state_err)
  );

  rsf_preg #(
      .WIDTH(RSF_TMO_W)
  ) u_quiet (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (quiet_d),
      .q    (quiet_q),
      .err  (quiet_err)
  );

  assign run   = (state_q == StRun);
  assign quiet = (state_q == StQuiet);
  assign clear = (state_q == StDisabled);

  rsf_crd_src u_src (
      .clk             (clk),
      .rst_n           (rst_n),
      .lat             (sm_latent),
      .tv_req          (sm_tv_req),
      .run             (run),
      .clear           (clear),
      .csr_class_mode  (csr_class_mode),
      .ing_voq_cells   (ing_voq_cells),
      .ing_voq_head_len(ing_voq_head_len),
      .spr_sent_valid  (spr_sent_valid),
      .spr_sent_voq    (spr_sent_voq),
      .gnt_valid       (rx_valid),
      .gnt_peer        (rx_peer),
      .gnt_lane_valid  (rx_gnt_valid),
      .gnt_lane_resync (rx_gnt_resync),
      .gnt_lane_epoch  (rx_gnt_epoch),
      .gnt_lane_limit  (rx_gnt_limit),
      .restart_valid   (restart_valid),
      .restart_peer    (restart_peer),
      .crd_voq_elig    (elig_q),
      .crd_voq_next_seq(crd_voq_next_seq),
      .src_req_valid   (src_req_valid),
      .src_req_sync    (src_req_sync),
      .src_req_epoch   (src_req_epoch),
      .src_req_end     (src_req_end),
      .src_trigger     (src_trigger),
      .src_parity_err  (src_parity_err),
      .src_tvec_err    (src_tvec_err)
  );

  rsf_crd_dst u_dst (
      .clk               (clk),
      .rst_n             (rst_n),
      .lat               (sm_latent),
      .tv_req            (sm_tv_req),
      .run               (run),
      .clear             (clear),
      .req_valid         (rx_valid),
      .req_peer          (rx_peer),
      .req_lane_valid    (rx_req_valid),
      .req_lane_sync     (rx_req_sync),
      .req_lane_epoch    (rx_req_epoch),
      .req_lane_backlog  (rx_req_backlog),
      .req_lane_next     (rx_req_next),
      .req_lane_end      (rx_req_end),
      .restart_valid     (restart_valid),
      .restart_peer      (restart_peer),
      .sent_valid        (sent_valid),
      .sent_peer         (sent_peer),
      .sent_limit        (sent_limit),
      .sent_resync       (sent_resync),
      .sch_we            (sch_we),
      .sch_win           (sch_win),
      .sch_limit         (sch_limit),
      .sch_freed         (sch_freed),
      .sch_deficit       (sch_deficit),
      .sch_hint          (sch_hint),
      .sch_wait          (sch_wait),
      .sch_add           (sch_add),
      .sch_release       (sch_release),
      .reclaim_mask      (reclaim_mask),
      .rob_win_freed     (rob_win_freed),
      .crd_win_limit     (crd_win_limit),
      .crd_win_synced    (crd_win_synced),
      .crd_win_src_next  (crd_win_src_next),
      .crd_win_sync_valid(sync_valid),
      .crd_win_sync_win  (crd_win_sync_win),
      .crd_win_sync_seq  (crd_win_sync_seq),
      .win_qend          (win_qend),
      .win_end           (win_end),
      .win_freed         (win_freed),
      .win_sent_limit    (win_sent_limit),
      .win_deficit       (win_deficit),
      .win_epoch         (win_epoch),
      .win_resync        (win_resync),
      .win_ready         (win_ready),
      .win_active        (win_active),
      .reserved          (reserved),
      .dst_trigger       (dst_trigger),
      .dst_parity_err    (dst_parity_err),
      .dst_tvec_err      (dst_tvec_err)
  );

  rsf_crd_sched u_sched (
      .clk           (clk),
      .rst_n         (rst_n),
      .lat           (sm_latent),
      .tv_req        (sm_tv_req),
      .active        (!clear && !state_bad),
      .csr_class_mode(csr_class_mode),
      .csr_quantum   (csr_quantum),
      .csr_drain_rate(csr_drain_rate),
      .csr_sched_part(csr_sched_part),
      .csr_refresh   (csr_refresh),
      .win_ready     (win_ready),
      .win_active    (win_active),
      .win_limit     (crd_win_limit),
      .win_qend      (win_qend),
      .win_end       (win_end),
      .win_freed     (win_freed),
      .win_sent_limit(win_sent_limit),
      .win_deficit   (win_deficit),
      .rob_win_freed (rob_win_freed),
      .reserved      (reserved),
      .sync_apply    (sync_valid),
      .sync_win      (crd_win_sync_win),
      .restart_valid (restart_valid),
      .restart_peer  (restart_peer),
      .sch_we        (sch_we),
      .sch_win       (sch_win),
      .sch_limit     (sch_limit),
      .sch_freed     (sch_freed),
      .sch_deficit   (sch_deficit),
      .sch_hint      (sch_hint),
      .sch_wait      (sch_wait),
      .sch_add       (sch_add),
      .sch_release   (sch_release),
      .sch_trigger   (sch_trigger),
      .reclaim_mask  (reclaim_mask),
      .sch_parity_err(sch_parity_err),
      .sch_tvec_err  (sch_tvec_err)
  );

  rsf_crd_msg u_msg (
      .clk               (clk),
      .rst_n             (rst_n),
      .lat               (sm_latent),
      .tv_req            (sm_tv_req),
      .run               (run),
      .quiet             (quiet),
      .clear             (clear),
      .sm_kill           (sm_kill),
      .csr_ep_id         (csr_ep_id),
      .csr_ep_count      (csr_ep_count),
      .csr_peer_en       (csr_peer_en),
      .csr_refresh       (csr_refresh),
      .csr_quiet         (csr_quiet),
      .spr_plane_active  (spr_plane_active),
      .spr_ctl_rx_valid  (spr_ctl_rx_valid),
      .spr_ctl_rx_src    (spr_ctl_rx_src),
      .spr_ctl_rx_seq    (spr_ctl_rx_seq),
      .spr_ctl_rx_payload(spr_ctl_rx_payload),
      .spr_ctl_ready     (spr_ctl_ready),
      .ing_voq_cells     (ing_voq_cells),
      .src_next_seq      (crd_voq_next_seq),
      .src_req_valid     (src_req_valid),
      .src_req_sync      (src_req_sync),
      .src_req_epoch     (src_req_epoch),
      .src_req_end       (src_req_end),
      .src_trigger       (src_trigger),
      .win_limit         (crd_win_limit),
      .win_synced        (crd_win_synced),
      .win_epoch         (win_epoch),
      .win_resync        (win_resync),
      .dst_trigger       (dst_trigger),
      .sch_trigger       (sch_trigger),
      .crd_ctl_valid     (ctl_valid),
      .crd_ctl_peer      (crd_ctl_peer),
      .crd_ctl_plane_mask(crd_ctl_plane_mask),
      .crd_ctl_payload   (crd_ctl_payload),
      .rx_valid          (rx_valid),
      .rx_peer           (rx_peer),
      .rx_req_valid      (rx_req_valid),
      .rx_req_sync       (rx_req_sync),
      .rx_req_epoch      (rx_req_epoch),
      .rx_req_backlog    (rx_req_backlog),
      .rx_req_next       (rx_req_next),
      .rx_req_end        (rx_req_end),
      .rx_gnt_valid      (rx_gnt_valid),
      .rx_gnt_resync     (rx_gnt_resync),
      .rx_gnt_epoch      (rx_gnt_epoch),
      .rx_gnt_limit      (rx_gnt_limit),
      .restart_valid     (restart_valid),
      .restart_peer      (restart_peer),
      .sent_valid        (sent_valid),
      .sent_peer         (sent_peer),
      .sent_limit        (sent_limit),
      .sent_resync       (sent_resync),
      .stale_evt         (stale_evt),
      .msg_parity_err    (msg_parity_err),
      .msg_tvec_err      (msg_tvec_err)
  );

  // An invalid state code holds every output that moves cells or credit.
  assign crd_voq_elig = run ? elig_q : {RSF_NUM_VOQ{1'b0}};
  assign crd_quiet = !run;
  assign crd_ctl_valid = ctl_valid && !state_bad;
  assign crd_win_sync_valid = sync_valid && !state_bad;

  // events
  assign crd_drop_evt[0] = stale_evt;
  assign crd_resync_evt = crd_win_sync_valid || (sent_valid && (|sent_resync));
  assign crd_peer_restart_evt = restart_valid;

  // checkers
  assign crd_chk[RSF_CHK_PARITY] = state_err || quiet_err || src_parity_err || dst_parity_err ||
                                   sch_parity_err || msg_parity_err;
  assign crd_chk[RSF_CHK_FSM] = state_bad;
  assign crd_chk[RSF_CHK_TVEC] = src_tvec_err || dst_tvec_err || sch_tvec_err || msg_tvec_err;
  assign crd_chk[RSF_CHK_RELCMP] = 1'b0;
  assign crd_chk[RSF_CHK_ECC1] = 1'b0;
  assign crd_chk[RSF_CHK_ECC2] = 1'b0;
  assign crd_chk[RSF_CHK_CRC] = 1'b0;

endmodule
