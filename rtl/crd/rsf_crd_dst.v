// Destination side of the credit protocol, one window word per (source,
// class) in two tables read and written together. The pipeline has the same
// four stages as the source side and serves request lanes, frees from rob,
// sync retries, peer unsyncs, scheduler visits and the reclaim and refresh
// scans. All credit accounting happens in the compute stage, so the reserved
// sum and the single outstanding sync never race.
module rsf_crd_dst (
    clk,
    rst_n,
    lat,
    tv_req,
    run,
    clear,
    csr_class_mode,
    csr_quantum,
    csr_sched_part,
    rob_free_valid,
    rob_free_win,
    rob_free_seq,
    rob_free_epoch,
    rob_drain_cells,
    rob_sync_ack_valid,
    lane_valid,
    lane_peer,
    lane_bits,
    lane_done,
    unsync_mask,
    forget_mask,
    pick_valid,
    pick_win,
    pick_take,
    push_valid,
    push_win,
    visit_done,
    visit_gc,
    visit_blocked,
    grant_cells,
    completion,
    starve_see,
    tokens,
    reclaim_fire,
    reclaim_all,
    tx_rd_en,
    tx_rd_addr,
    tx_rd_data,
    trigger_valid,
    trigger_peer,
    crd_win_upd_valid,
    crd_win_upd_win,
    crd_win_upd_limit,
    crd_win_upd_src_next,
    crd_win_upd_synced,
    crd_sync_valid,
    crd_sync_win,
    crd_sync_seq,
    crd_sync_epoch,
    resync_evt,
    free_overflow,
    parity_err,
    tvec_err,
    ecc1_err,
    ecc2_err
);

  // The shared include files hold constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  `include "rsf_cell.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DeficitW = 10;
  localparam integer ResW = 10;
  localparam integer GrantW = 7;

  // Grant table word
  localparam integer LimitLo = 0;
  localparam integer FreedLo = 12;
  localparam integer EpochLo = 24;
  localparam integer SyncedBit = 27;
  localparam integer DeficitLo = 28;
  localparam integer RobEpochLo = 38;
  localparam integer UnsentLo = 41;
  localparam integer ResyncBit = 44;
  localparam integer ResyncEpochLo = 45;
  localparam integer GrantWordW = 48;

  // Request table word, placed above the grant word
  localparam integer NextLo = 48;
  localparam integer QendLo = 60;
  localparam integer EndLo = 72;
  localparam integer PendBit = 84;
  localparam integer PendEpochLo = 85;
  localparam integer KeptBit = 88;
  localparam integer ReqWordW = 41;
  localparam integer WordW = GrantWordW + ReqWordW;

  // Request lane: {valid, sync, epoch, backlog, next, end}
  localparam integer LaneW = 2 + RSF_EPOCH_W + 3 * RSF_SEQ_W;

  // Grant lane for the message block: {valid, resync, epoch, limit}
  localparam integer GntW = 2 + RSF_EPOCH_W + RSF_SEQ_W;

  localparam [2:0] OpInit = 3'd0;
  localparam [2:0] OpLane = 3'd1;
  localparam [2:0] OpFree = 3'd2;
  localparam [2:0] OpVisit = 3'd3;
  localparam [2:0] OpRetry = 3'd4;
  localparam [2:0] OpUnsync = 3'd5;
  localparam [2:0] OpClear = 3'd6;
  localparam [2:0] OpScan = 3'd7;

  localparam integer ArgW = LaneW;
  localparam integer ReqStageW = 1 + 3 + RSF_WIN_W + ArgW;
  localparam integer HistW = 1 + RSF_WIN_W + WordW;

  input wire clk;
  input wire rst_n;
  input wire lat;
  input wire tv_req;
  input wire run;
  input wire clear;
  input wire [RSF_NUM_CLASSES*RSF_MODE_W-1:0] csr_class_mode;
  input wire [RSF_NUM_CLASSES*RSF_QUANTUM_W-1:0] csr_quantum;
  input wire [RSF_PART_W-1:0] csr_sched_part;
  input wire rob_free_valid;
  input wire [RSF_WIN_W-1:0] rob_free_win;
  input wire [RSF_SEQ_W-1:0] rob_free_seq;
  input wire [RSF_EPOCH_W-1:0] rob_free_epoch;
  input wire [RSF_HELD_W-1:0] rob_drain_cells;
  input wire rob_sync_ack_valid;
  input wire lane_valid;
  input wire [RSF_EP_W-1:0] lane_peer;
  input wire [RSF_NUM_CLASSES*LaneW-1:0] lane_bits;
  output wire lane_done;
  input wire [RSF_NUM_EP-1:0] unsync_mask;
  input wire [RSF_NUM_EP-1:0] forget_mask;
  input wire pick_valid;
  input wire [RSF_WIN_W-1:0] pick_win;
  output wire pick_take;
  output wire push_valid;
  output wire [RSF_WIN_W-1:0] push_win;
  output wire visit_done;
  output wire visit_gc;
  output wire visit_blocked;
  output wire [GrantW-1:0] grant_cells;
  output wire completion;
  output wire starve_see;
  input wire [GrantW-1:0] tokens;
  input wire reclaim_fire;
  input wire reclaim_all;
  input wire tx_rd_en;
  input wire [RSF_WIN_W-1:0] tx_rd_addr;
  output wire [GntW-1:0] tx_rd_data;
  output wire trigger_valid;
  output wire [RSF_EP_W-1:0] trigger_peer;
  output wire crd_win_upd_valid;
  output wire [RSF_WIN_W-1:0] crd_win_upd_win;
  output wire [RSF_SEQ_W-1:0] crd_win_upd_limit;
  output wire [RSF_SEQ_W-1:0] crd_win_upd_src_next;
  output wire crd_win_upd_synced;
  output wire crd_sync_valid;
  output wire [RSF_WIN_W-1:0] crd_sync_win;
  output wire [RSF_SEQ_W-1:0] crd_sync_seq;
  output wire [RSF_EPOCH_W-1:0] crd_sync_epoch;
  output wire resync_evt;
  output wire free_overflow;
  output wire parity_err;
  output wire tvec_err;
  output wire ecc1_err;
  output wire ecc2_err;

  // Arbiter
  wire                                       scan_active;
  wire                                       scan_init;
  wire [                      RSF_WIN_W-1:0] scan_idx;
  wire                                       unsync_active;
  wire [                      RSF_WIN_W-1:0] unsync_idx;
  wire                                       unsync_forget;
  wire [                RSF_NUM_CLASSES-1:0] lane_mask;
  wire [                    RSF_CLASS_W-1:0] lane_pick;
  wire [                      RSF_WIN_W+1:0] reclaim_q;
  reg  [                      RSF_WIN_W+1:0] reclaim_d;
  wire [                      RSF_WIN_W+1:0] refresh_q;
  reg                                        idle_slot;
  wire [                    RSF_NUM_WIN-1:0] needvisit_q;
  reg  [                    RSF_NUM_WIN-1:0] needvisit_d;
  wire [                      RSF_WIN_W-1:0] retry_idx;
  wire                                       retry_any;
  wire                                       retry_flight_q;
  wire                                       retry_ready;
  wire [RSF_WIN_W+RSF_SEQ_W+RSF_EPOCH_W-1:0] free_head;
  wire                                       free_empty;
  wire                                       free_full;
  wire [                                2:0] free_count;
  wire                                       free_turn_q;
  wire                                       lane_ready;
  wire                                       free_first;
  reg                                        take_scan;
  reg                                        take_free;
  reg                                        take_retry;
  reg                                        take_unsync;
  reg                                        take_lane;
  reg                                        take_reclaim;
  reg                                        take_visit;
  reg                                        take_refresh;
  reg  [                      ReqStageW-1:0] s0_d;

  // Pipeline
  wire [                      ReqStageW-1:0] s0_q;
  wire [                      ReqStageW-1:0] s1_q;
  wire [                      ReqStageW-1:0] s2_q;
  wire                                       s1_check;
  wire [                                1:0] ecc_q;

  // Compute
  wire                                       s2_valid;
  wire [                                2:0] s2_op;
  wire [                      RSF_WIN_W-1:0] s2_idx;
  wire [                           ArgW-1:0] s2_arg;
  wire [                          WordW-1:0] s2_cur;
  reg  [                          WordW-1:0] s2_new;
  wire [                      RSF_SEQ_W-1:0] cur_limit;
  wire [                      RSF_SEQ_W-1:0] cur_freed;
  wire [                    RSF_EPOCH_W-1:0] cur_epoch;
  wire                                       cur_synced;
  wire [                       DeficitW-1:0] cur_deficit;
  wire [                    RSF_EPOCH_W-1:0] cur_rob_epoch;
  wire [                                2:0] cur_unsent;
  wire                                       cur_resync;
  wire [                      RSF_SEQ_W-1:0] cur_next;
  wire [                      RSF_SEQ_W-1:0] cur_qend;
  wire                                       cur_pend;
  wire [                    RSF_EPOCH_W-1:0] cur_pend_epoch;
  wire                                       cur_kept;
  wire [                     RSF_MODE_W-1:0] s2_mode;
  wire                                       s2_gc;
  wire                                       lane_on;
  wire                                       lane_sync;
  wire [                    RSF_EPOCH_W-1:0] lane_epoch;
  wire [                      RSF_SEQ_W-1:0] lane_backlog;
  wire [                      RSF_SEQ_W-1:0] lane_next;
  wire [                      RSF_SEQ_W-1:0] lane_end;
  wire                                       lane_epoch_match;
  wire                                       lane_sync_req;
  wire [                      RSF_SEQ_W-1:0] sync_next;
  wire [                    RSF_EPOCH_W-1:0] sync_epoch;
  wire [                      RSF_SEQ_W-1:0] held;
  wire [                      RSF_SEQ_W-1:0] next_gap;
  wire                                       next_behind;
  wire                                       next_equal;
  wire [                      RSF_SEQ_W-1:0] limit_gap;
  wire                                       ahead_behind;
  wire                                       ahead_equal;
  wire                                       ahead;
  wire [                      RSF_SEQ_W-1:0] gain;
  wire                                       gain_behind;
  wire                                       defer;
  wire [                      RSF_SEQ_W-1:0] free_seq;
  wire [                    RSF_EPOCH_W-1:0] free_epoch;
  wire                                       visit_ok;
  wire [                         GrantW-1:0] visit_cells;
  wire                                       visit_completion;
  wire [                       DeficitW-1:0] visit_deficit;
  wire                                       visit_demand;
  wire                                       visit_starve;
  wire                                       visit_room_short;
  wire                                       cur_demand;
  wire [                           GrantW:0] unsent_sum;
  wire [                  RSF_QUANTUM_W-1:0] quantum;
  reg                                        do_apply;
  reg                                        do_drop;
  reg                                        need_retry;
  reg                                        s2_trigger;
  reg                                        s2_push;
  reg                                        s2_resync;
  reg  [                           ResW-1:0] res_release;
  reg  [                           ResW-1:0] res_add;
  wire                                       s2_upd;

  // Credit space
  wire [                           ResW-1:0] room;
  wire                                       sync_busy;

  // Write-back
  wire [                          HistW-1:0] s3_q;
  wire [                                1:0] s3_side_q;
  wire [                      RSF_WIN_W-1:0] s3_idx;
  wire [                          WordW-1:0] s3_word;
  wire [                           GntW-1:0] s3_lane;
  wire [                       RSF_EP_W+1:0] event_q;
  wire [                       RSF_EP_W+1:0] event_d;
  wire                                       parity_event_err;

  wire [                                1:0] tx_ecc_q;

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                           ResW-1:0] reserved_q;
  wire [                                1:0] ram_double;
  wire                                       s3_write;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [                               10:0] reg_err;
  wire [                                4:0] cmp_err;

  genvar c;

  // Outputs of shared primitives we do not need here
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   unused_held_behind;
  wire [RSF_NUM_WIN-1:0] retry_onehot;
  wire                   unused_held_equal;
  wire                   unused_gain_equal;
  wire [            3:0] unused_tv_done;
  /* verilator lint_on UNUSEDSIGNAL */

  rsf_crd_feed u_feed (
      .clk          (clk),
      .rst_n        (rst_n),
      .lat          (lat),
      .clear        (clear),
      .unsync_mask  (unsync_mask),
      .forget_mask  (forget_mask),
      .lane_valid   (lane_valid),
      .lane_mask    (lane_mask),
      .take_scan    (take_scan),
      .take_unsync  (take_unsync),
      .take_lane    (take_lane),
      .scan_active  (scan_active),
      .scan_init    (scan_init),
      .scan_idx     (scan_idx),
      .unsync_active(unsync_active),
      .unsync_idx   (unsync_idx),
      .unsync_forget(unsync_forget),
      .lane_ready   (lane_ready),
      .lane_pick    (lane_pick),
      .lane_done    (lane_done),
      .parity_err   (reg_err[0])
  );

  generate
    for (c = 0; c < RSF_NUM_CLASSES; c = c + 1) begin : g_lane_mask
      assign lane_mask[c] = lane_bits[c*LaneW+LaneW-1];
    end
  endgenerate

  // reclaim scan: {active, every tier, index}
  always @* begin
    reclaim_d = reclaim_q;
    if (take_reclaim) begin
      reclaim_d[RSF_WIN_W-1:0] = reclaim_q[RSF_WIN_W-1:0] + 1'b1;
      if (reclaim_q[RSF_WIN_W-1:0] == {RSF_WIN_W{1'b1}}) begin
        reclaim_d[RSF_WIN_W+1] = 1'b0;
      end
    end else if (!reclaim_q[RSF_WIN_W+1] && reclaim_fire) begin
      reclaim_d = {1'b1, reclaim_all, {RSF_WIN_W{1'b0}}};
    end
    if (clear) begin
      reclaim_d = {(RSF_WIN_W + 2) {1'b0}};
    end
  end

  rsf_preg #(
      .WIDTH(RSF_WIN_W + 2)
  ) u_reclaim (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (reclaim_d),
      .q    (reclaim_q),
      .err  (reg_err[1])
  );

  // Windows that wait for the single outstanding sync are retried one at a
  // time once rob has answered.
  rsf_rr_arb #(
      .N    (RSF_NUM_WIN),
      .IDX_W(RSF_WIN_W)
  ) u_retry_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .lat      (lat),
      .req      (needvisit_q),
      .advance  (take_retry),
      .grant    (retry_onehot),
      .grant_idx(retry_idx),
      .any      (retry_any),
      .err      (reg_err[2])
  );

  assign retry_ready = retry_any && !sync_busy && !retry_flight_q;

  // Frees wait in a short queue and take turns with the request lanes, and
  // they go first once the queue is nearly full because rob does not wait.
  rsf_fifo #(
      .WIDTH(RSF_WIN_W + RSF_SEQ_W + RSF_EPOCH_W),
      .DEPTH(4),
      .CNT_W(3)
  ) u_free_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .push (rob_free_valid && !clear),
      .wdata({rob_free_win, rob_free_epoch, rob_free_seq}),
      .pop  (take_free),
      .rdata(free_head),
      .full (free_full),
      .empty(free_empty),
      .count(free_count),
      .err  (reg_err[9])
  );

  assign free_overflow = rob_free_valid && !clear && free_full;
  assign free_first = !lane_ready || free_turn_q || (free_count >= 3'd3);

  rsf_preg #(
      .WIDTH(1)
  ) u_free_turn (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (lane_ready && !free_empty && (take_free || take_lane)),
      .d    (take_lane),
      .q    (free_turn_q),
      .err  (reg_err[10])
  );

  // arbiter
  always @* begin
    take_scan = scan_active;
    take_free = !take_scan && !free_empty && free_first;
    take_retry = !take_scan && !take_free && retry_ready;
    take_unsync = !take_scan && !take_free && !take_retry && unsync_active;
    take_lane = !take_scan && !take_free && !take_retry && !take_unsync && lane_ready;
    take_reclaim = !take_scan && !take_free && !take_retry && !take_unsync && !take_lane &&
                   reclaim_q[RSF_WIN_W+1];
    take_visit   = !take_scan && !take_free && !take_retry && !take_unsync && !take_lane &&
                   !take_reclaim && pick_valid;
    idle_slot = !take_scan && !take_free && !take_retry && !take_unsync && !take_lane &&
                   !take_reclaim && !take_visit;
    take_refresh = idle_slot && (refresh_q[1:0] == 2'b11);
    if (take_scan) begin
      s0_d = {1'b1, scan_init ? OpInit : OpClear, scan_idx, {ArgW{1'b0}}};
    end else if (take_free) begin
      s0_d = {
        1'b1,
        OpFree,
        free_head[RSF_SEQ_W+RSF_EPOCH_W+:RSF_WIN_W],
        {(ArgW - RSF_EPOCH_W - RSF_SEQ_W) {1'b0}},
        free_head[RSF_SEQ_W+RSF_EPOCH_W-1:0]
      };
    end else if (take_retry) begin
      s0_d = {1'b1, OpRetry, retry_idx, {ArgW{1'b0}}};
    end else if (take_unsync) begin
      s0_d = {1'b1, OpUnsync, unsync_idx, {(ArgW - 1) {1'b0}}, unsync_forget};
    end else if (take_lane) begin
      s0_d = {1'b1, OpLane, lane_peer, lane_pick, lane_bits[lane_pick*LaneW+:LaneW]};
    end else if (take_reclaim) begin
      s0_d = {
        1'b1, OpScan, reclaim_q[RSF_WIN_W-1:0], {(ArgW - 2) {1'b0}}, reclaim_q[RSF_WIN_W], 1'b1
      };
    end else if (take_visit) begin
      s0_d = {1'b1, OpVisit, pick_win, {ArgW{1'b0}}};
    end else if (take_refresh) begin
      s0_d = {1'b1, OpScan, refresh_q[RSF_WIN_W+1:2], {ArgW{1'b0}}};
    end else begin
      s0_d = {ReqStageW{1'b0}};
    end
  end

  assign pick_take = take_visit;

  rsf_preg #(
      .WIDTH(RSF_WIN_W + 2)
  ) u_refresh (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (idle_slot),
      .d    (refresh_q + 1'b1),
      .q    (refresh_q),
      .err  (reg_err[3])
  );

  // request stages
  rsf_preg #(
      .WIDTH(3 * ReqStageW)
  ) u_stage (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({s0_d, s0_q, s1_q}),
      .q    ({s0_q, s1_q, s2_q}),
      .err  (reg_err[4])
  );

  // window tables
  assign s2_valid = s2_q[ReqStageW-1];
  assign s2_op = s2_q[ReqStageW-2-:3];
  assign s2_idx = s2_q[ArgW+:RSF_WIN_W];
  assign s2_arg = s2_q[ArgW-1:0];

  // Words are not checked until the scan after reset has written them all.
  assign s1_check = s1_q[ReqStageW-1] && (s1_q[ReqStageW-2-:3] != OpInit) &&
                    !(scan_active && scan_init);

  rsf_crd_table #(
      .IDX_W (RSF_WIN_W),
      .WORD_W(WordW),
      .LOW_W (GrantWordW),
      .SIDE_W(2)
  ) u_table (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (lat),
      .rd_en     (s0_q[ReqStageW-1]),
      .rd_idx    (s0_q[ArgW+:RSF_WIN_W]),
      .check     (s1_check),
      .zero      (s2_op == OpInit),
      .cur_idx   (s2_idx),
      .cur_word  (s2_cur),
      .wr_en     (s2_valid),
      .wr_word   (s2_new),
      .side_d    ({s2_valid, s2_upd}),
      .side_q    (s3_side_q),
      .s3_q      (s3_q),
      .ram_double(ram_double),
      .ecc_q     (ecc_q),
      .parity_err(reg_err[5])
  );

  assign cur_limit = s2_cur[LimitLo+:RSF_SEQ_W];
  assign cur_freed = s2_cur[FreedLo+:RSF_SEQ_W];
  assign cur_epoch = s2_cur[EpochLo+:RSF_EPOCH_W];
  assign cur_synced = s2_cur[SyncedBit];
  assign cur_deficit = s2_cur[DeficitLo+:DeficitW];
  assign cur_rob_epoch = s2_cur[RobEpochLo+:RSF_EPOCH_W];
  assign cur_unsent = s2_cur[UnsentLo+:3];
  assign cur_resync = s2_cur[ResyncBit];
  assign cur_next = s2_cur[NextLo+:RSF_SEQ_W];
  assign cur_qend = s2_cur[QendLo+:RSF_SEQ_W];
  assign cur_pend = s2_cur[PendBit];
  assign cur_pend_epoch = s2_cur[PendEpochLo+:RSF_EPOCH_W];
  assign cur_kept = s2_cur[KeptBit];

  assign s2_mode = csr_class_mode[s2_idx[RSF_CLASS_W-1:0]*RSF_MODE_W+:RSF_MODE_W];
  assign s2_gc = (s2_mode == RSF_MODE_GC);
  assign quantum = csr_quantum[s2_idx[RSF_CLASS_W-1:0]*RSF_QUANTUM_W+:RSF_QUANTUM_W];

  // The source raises a lane only while its flow has credit packets, which
  // can outlast the class's credit mode, so the mode is not checked here.
  assign lane_on = run && (s2_op == OpLane) && s2_arg[LaneW-1];
  assign lane_sync = s2_arg[LaneW-2];
  assign lane_epoch = s2_arg[3*RSF_SEQ_W+:RSF_EPOCH_W];
  assign lane_backlog = s2_arg[2*RSF_SEQ_W+:RSF_SEQ_W];
  assign lane_next = s2_arg[RSF_SEQ_W+:RSF_SEQ_W];
  assign lane_end = s2_arg[0+:RSF_SEQ_W];
  assign lane_epoch_match = (lane_epoch == cur_epoch);
  // After a peer loss the window keeps its applied epoch, and a sync request
  // of that epoch gets a resync, because the grant it was answered with may
  // still reach the source.
  assign lane_sync_req = lane_sync &&
      (cur_synced ? !lane_epoch_match : !(cur_kept && lane_epoch_match));
  assign free_seq = s2_arg[0+:RSF_SEQ_W];
  assign free_epoch = s2_arg[RSF_SEQ_W+:RSF_EPOCH_W];

  // The sync under test is the lane's own, or the one parked in the word.
  assign sync_next = (s2_op == OpLane) ? lane_next : cur_next;
  assign sync_epoch = (s2_op == OpLane) ? lane_epoch : cur_pend_epoch;

  rsf_seqcmp_chk u_held_cmp (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (lat),
      .use_valid (s2_valid),
      .a         (cur_limit),
      .b         (cur_freed),
      .diff      (held),
      .a_behind_b(unused_held_behind),
      .equal     (unused_held_equal),
      .tv_req    (tv_req),
      .err       (cmp_err[0]),
      .tv_done   (unused_tv_done[0])
  );

  rsf_seqcmp_chk u_defer_cmp (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (lat),
      .use_valid (s2_valid && ((s2_op == OpLane) || (s2_op == OpRetry))),
      .a         (sync_next),
      .b         (cur_freed),
      .diff      (next_gap),
      .a_behind_b(next_behind),
      .equal     (next_equal),
      .tv_req    (tv_req),
      .err       (cmp_err[1]),
      .tv_done   (unused_tv_done[1])
  );

  rsf_seqcmp_chk u_ahead_cmp (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (lat),
      .use_valid (s2_valid && (s2_op == OpLane)),
      .a         (lane_next),
      .b         (cur_limit),
      .diff      (limit_gap),
      .a_behind_b(ahead_behind),
      .equal     (ahead_equal),
      .tv_req    (tv_req),
      .err       (cmp_err[2]),
      .tv_done   (unused_tv_done[2])
  );

  rsf_seqcmp_chk u_gain_cmp (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (lat),
      .use_valid (s2_valid && (s2_op == OpFree)),
      .a         (free_seq),
      .b         (cur_freed),
      .diff      (gain),
      .a_behind_b(gain_behind),
      .equal     (unused_gain_equal),
      .tv_req    (tv_req),
      .err       (cmp_err[3]),
      .tv_done   (unused_tv_done[3])
  );

  assign ahead = !ahead_behind && !ahead_equal && (limit_gap != {RSF_SEQ_W{1'b0}});

  // A sync whose next_seq lies inside (freed, limit] of a synced window waits
  // until rob has freed up to it, so no cell in flight is lost.
  assign defer = cur_synced && !next_behind && !next_equal && (next_gap <= held);

  // scheduler visit
  assign visit_ok = s2_valid && (s2_op == OpVisit) && run && cur_synced && !cur_pend && !cur_resync;

  rsf_crd_grant u_grant (
      .clk        (clk),
      .rst_n      (rst_n),
      .lat        (lat),
      .tv_req     (tv_req),
      .check      (s2_valid && ((s2_op == OpVisit) || (s2_op == OpFree) || (s2_op == OpScan))),
      .visit      (visit_ok),
      .limit      (cur_limit),
      .freed      (cur_freed),
      .pkt_end    (s2_cur[EndLo+:RSF_SEQ_W]),
      .qend       (cur_qend),
      .deficit    (cur_deficit),
      .quantum    (quantum),
      .room       (room),
      .tokens     (tokens),
      .grant_cells(visit_cells),
      .completion (visit_completion),
      .deficit_new(visit_deficit),
      .demand_left(visit_demand),
      .starve_see (visit_starve),
      .room_short (visit_room_short),
      .demand     (cur_demand),
      .tvec_err   (cmp_err[4])
  );

  assign unsent_sum = {{(GrantW - 2) {1'b0}}, cur_unsent} + {1'b0, visit_cells};

  // new window word
  always @* begin
    s2_new      = s2_cur;
    do_apply    = 1'b0;
    do_drop     = 1'b0;
    need_retry  = 1'b0;
    s2_trigger  = 1'b0;
    s2_push     = 1'b0;
    s2_resync   = 1'b0;
    res_release = {ResW{1'b0}};
    res_add     = {ResW{1'b0}};
    case (s2_op)
      OpClear: begin
        s2_new[SyncedBit] = 1'b0;
        s2_new[KeptBit] = 1'b0;
        s2_new[PendBit] = 1'b0;
        s2_new[ResyncBit] = 1'b0;
        s2_new[FreedLo+:RSF_SEQ_W] = cur_limit;
        s2_new[DeficitLo+:DeficitW] = {DeficitW{1'b0}};
        s2_new[RobEpochLo+:RSF_EPOCH_W] = cur_rob_epoch + 1'b1;
      end
      OpLane: begin
        if (lane_on && lane_sync_req) begin
          s2_new[NextLo+:RSF_SEQ_W] = lane_next;
          s2_new[QendLo+:RSF_SEQ_W] = lane_next + lane_backlog;
          s2_new[EndLo+:RSF_SEQ_W] = lane_end;
          s2_new[PendBit] = 1'b1;
          s2_new[PendEpochLo+:RSF_EPOCH_W] = lane_epoch;
          do_apply = !defer && !sync_busy;
          need_retry = !defer && sync_busy;
        end else if (lane_on) begin
          // A request answered with a resync leaves the window as it is,
          // so rob never sees a next_seq past the limit. Any other request
          // is stored unless it is a leftover from before the last sync, or
          // a sync is parked in the word.
          if ((!cur_synced && !cur_pend) || (cur_synced && lane_epoch_match && ahead)) begin
            s2_new[ResyncBit] = 1'b1;
            s2_new[ResyncEpochLo+:RSF_EPOCH_W] = lane_epoch;
            s2_trigger = 1'b1;
            s2_resync = !cur_resync;
          end else if (cur_synced && lane_epoch_match && !cur_pend) begin
            s2_new[NextLo+:RSF_SEQ_W] = lane_next;
            s2_new[QendLo+:RSF_SEQ_W] = lane_next + lane_backlog;
            s2_new[EndLo+:RSF_SEQ_W] = lane_end;
            s2_push = 1'b1;
          end
        end
      end
      OpFree: begin
        if ((free_epoch == cur_rob_epoch) && !gain_behind && (gain <= held)) begin
          s2_new[FreedLo+:RSF_SEQ_W] = free_seq;
          res_release = gain[ResW-1:0];
          s2_push = cur_synced && !cur_pend && !cur_resync && cur_demand;
          need_retry = cur_pend;
        end
      end
      OpRetry: begin
        if (cur_pend) begin
          do_apply   = !defer && !sync_busy;
          need_retry = !defer && sync_busy;
        end else if (!cur_synced && (held != {RSF_SEQ_W{1'b0}})) begin
          do_drop = !sync_busy;
          need_retry = sync_busy;
        end
      end
      OpUnsync: begin
        s2_new[SyncedBit] = 1'b0;
        s2_new[KeptBit] = !s2_arg[0] && (cur_synced || cur_kept);
        s2_new[PendBit] = 1'b0;
        s2_new[ResyncBit] = 1'b0;
        s2_new[DeficitLo+:DeficitW] = {DeficitW{1'b0}};
        do_drop = (held != {RSF_SEQ_W{1'b0}}) && !sync_busy;
        need_retry = (held != {RSF_SEQ_W{1'b0}}) && sync_busy;
      end
      OpVisit: begin
        if (visit_ok) begin
          s2_new[LimitLo+:RSF_SEQ_W] = cur_limit + {{(RSF_SEQ_W - GrantW) {1'b0}}, visit_cells};
          s2_new[DeficitLo+:DeficitW] = visit_deficit;
          res_add = {{(ResW - GrantW) {1'b0}}, visit_cells};
          s2_push = visit_demand;
          // A completion grant, or eight cells granted since the last one
          // queued, asks for a control cell to the peer.
          if (visit_completion || (unsent_sum >= 8)) begin
            s2_new[UnsentLo+:3] = 3'd0;
            s2_trigger = 1'b1;
          end else begin
            s2_new[UnsentLo+:3] = unsent_sum[2:0];
          end
        end
      end
      OpScan: begin
        if (s2_arg[0]) begin
          if (run && cur_synced && !cur_pend && !cur_resync && (cur_qend == cur_next) &&
              (held != {RSF_SEQ_W{1'b0}}) && (s2_arg[1] || !s2_gc)) begin
            s2_new[ResyncBit] = 1'b1;
            s2_new[ResyncEpochLo+:RSF_EPOCH_W] = cur_epoch;
            s2_trigger = 1'b1;
            s2_resync = 1'b1;
          end
        end else begin
          s2_push = cur_synced && !cur_pend && !cur_resync && cur_demand;
        end
      end
      default: begin
      end
    endcase

    // sync applied, limit = freed = next_seq
    if (do_apply) begin
      s2_new[LimitLo+:RSF_SEQ_W] = sync_next;
      s2_new[FreedLo+:RSF_SEQ_W] = sync_next;
      s2_new[EpochLo+:RSF_EPOCH_W] = sync_epoch;
      s2_new[SyncedBit] = 1'b1;
      s2_new[KeptBit] = 1'b0;
      s2_new[DeficitLo+:DeficitW] = {DeficitW{1'b0}};
      s2_new[RobEpochLo+:RSF_EPOCH_W] = cur_rob_epoch + 1'b1;
      s2_new[UnsentLo+:3] = 3'd0;
      s2_new[ResyncBit] = 1'b0;
      s2_new[PendBit] = 1'b0;
      res_release = held[ResW-1:0];
      s2_trigger = 1'b1;
      s2_push = 1'b1;
      s2_resync = 1'b1;
    end

    // An unsynced window gives its cells back to rob under a new epoch.
    if (do_drop) begin
      s2_new[FreedLo+:RSF_SEQ_W] = cur_limit;
      s2_new[RobEpochLo+:RSF_EPOCH_W] = cur_rob_epoch + 1'b1;
      res_release = held[ResW-1:0];
    end

    if (!s2_valid) begin
      s2_trigger = 1'b0;
      s2_push = 1'b0;
      s2_resync = 1'b0;
    end
  end

  assign s2_upd = s2_valid && (s2_op != OpInit) &&
                  ((s2_new[LimitLo+:RSF_SEQ_W] != cur_limit) ||
                   (s2_new[NextLo+:RSF_SEQ_W] != cur_next) || (s2_new[SyncedBit] != cur_synced));

  // retry marks
  always @* begin
    needvisit_d = needvisit_q;
    if (take_retry) begin
      needvisit_d[retry_idx] = 1'b0;
    end
    if (s2_valid && need_retry) begin
      needvisit_d[s2_idx] = 1'b1;
    end
    if (clear) begin
      needvisit_d = {RSF_NUM_WIN{1'b0}};
    end
  end

  rsf_preg #(
      .WIDTH(RSF_NUM_WIN + 1)
  ) u_needvisit (
      .clk(clk),
      .rst_n(rst_n),
      .lat(lat),
      .en(1'b1),
      .d({
        needvisit_d, !clear && (take_retry || (retry_flight_q && !(s2_valid && (s2_op == OpRetry))))
      }),
      .q({needvisit_q, retry_flight_q}),
      .err(reg_err[7])
  );

  // Reserved space is the sum of limit - freed over the windows.
  rsf_crd_space u_space (
      .clk               (clk),
      .rst_n             (rst_n),
      .lat               (lat),
      .clear             (clear),
      .csr_sched_part    (csr_sched_part),
      .rob_drain_cells   (rob_drain_cells),
      .rob_sync_ack_valid(rob_sync_ack_valid),
      .res_add           (res_add),
      .res_release       (res_release),
      .sync_start        (s2_valid && (do_apply || do_drop)),
      .sync_win          (s2_idx),
      .sync_held         (held[ResW-1:0]),
      .sync_seq          (do_apply ? sync_next : cur_limit),
      .sync_epoch        (cur_rob_epoch + 1'b1),
      .room              (room),
      .sync_busy         (sync_busy),
      .reserved_q        (reserved_q),
      .crd_sync_valid    (crd_sync_valid),
      .crd_sync_win      (crd_sync_win),
      .crd_sync_seq      (crd_sync_seq),
      .crd_sync_epoch    (crd_sync_epoch),
      .parity_err        (reg_err[8])
  );

  // scheduler feedback, straight from the compute stage
  assign push_valid = s2_push;
  assign push_win = s2_idx;
  assign visit_done = s2_valid && (s2_op == OpVisit);
  assign visit_gc = s2_gc;
  // Only a window or space block lets a BE window go next. A GC window short
  // of tokens or deficit keeps its turn.
  assign visit_blocked = visit_demand && (visit_cells == {GrantW{1'b0}}) && visit_room_short;
  assign grant_cells = visit_cells;
  assign completion = visit_completion;
  assign starve_see = visit_starve;

  assign s3_write = s3_q[HistW-1];
  assign s3_idx = s3_q[WordW+:RSF_WIN_W];
  assign s3_word = s3_q[WordW-1:0];

  // window update toward rob, from the write-back flops
  assign crd_win_upd_valid = s3_side_q[0];
  assign crd_win_upd_win = s3_idx;
  assign crd_win_upd_limit = s3_word[LimitLo+:RSF_SEQ_W];
  assign crd_win_upd_src_next = s3_word[NextLo+:RSF_SEQ_W];
  assign crd_win_upd_synced = s3_word[SyncedBit];

  // grant lane of the written word
  assign s3_lane = {
    s3_word[SyncedBit] || s3_word[ResyncBit],
    s3_word[ResyncBit],
    s3_word[ResyncBit] ? s3_word[ResyncEpochLo+:RSF_EPOCH_W] : s3_word[EpochLo+:RSF_EPOCH_W],
    s3_word[LimitLo+:RSF_SEQ_W]
  };

  rsf_crd_lanes #(
      .IDX_W (RSF_WIN_W),
      .LANE_W(GntW)
  ) u_lanes (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (lat),
      .wr_en     (s3_side_q[1]),
      .wr_idx    (s3_idx),
      .wr_lane   (s3_lane),
      .rd_en     (tx_rd_en),
      .rd_idx    (tx_rd_addr),
      .rd_lane   (tx_rd_data),
      .ecc_q     (tx_ecc_q),
      .parity_err(reg_err[6])
  );

  // message trigger and resync event: {trigger, peer, resync}
  assign event_d = {s2_trigger, s2_idx[RSF_WIN_W-1:RSF_CLASS_W], s2_resync};

  rsf_preg #(
      .WIDTH(RSF_EP_W + 2)
  ) u_event (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (event_d),
      .q    (event_q),
      .err  (parity_event_err)
  );


  assign trigger_valid = event_q[RSF_EP_W+1];
  assign trigger_peer = event_q[1+:RSF_EP_W];
  assign resync_evt = event_q[0];

  assign parity_err = (|reg_err) | parity_event_err;
  assign tvec_err = |cmp_err;
  assign ecc1_err = ecc_q[1] || tx_ecc_q[1];
  assign ecc2_err = ecc_q[0] || tx_ecc_q[0];

endmodule
