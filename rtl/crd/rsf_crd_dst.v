// Destination side of the credit protocol, one window per (source, class).
// Requests from a control cell are applied to the four windows of the
// sending peer in one cycle. Sync requests only mark a window, and a single
// sync engine applies one marked window per cycle, because rob takes one
// sync pulse at a time. We keep the reserved space as a running sum: grants
// add to it, while freed advances (picked up one moved window per cycle and
// by the scheduler visit), syncs and peer restarts take from it.
module rsf_crd_dst (
    clk,
    rst_n,
    lat,
    tv_req,
    run,
    clear,
    req_valid,
    req_peer,
    req_lane_valid,
    req_lane_sync,
    req_lane_epoch,
    req_lane_backlog,
    req_lane_next,
    req_lane_end,
    restart_valid,
    restart_peer,
    sent_valid,
    sent_peer,
    sent_limit,
    sent_resync,
    sch_we,
    sch_win,
    sch_limit,
    sch_freed,
    sch_deficit,
    sch_hint,
    sch_wait,
    sch_add,
    sch_release,
    reclaim_mask,
    rob_win_freed,
    crd_win_limit,
    crd_win_synced,
    crd_win_src_next,
    crd_win_sync_valid,
    crd_win_sync_win,
    crd_win_sync_seq,
    win_qend,
    win_end,
    win_freed,
    win_sent_limit,
    win_deficit,
    win_epoch,
    win_resync,
    win_ready,
    win_active,
    reserved,
    dst_trigger,
    dst_parity_err,
    dst_tvec_err
);

  // The shared include files hold constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  `include "rsf_cell.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DeficitW = 10;
  localparam integer ReserveW = 10;

  input wire clk;
  input wire rst_n;
  input wire lat;
  input wire tv_req;
  input wire run;
  input wire clear;
  input wire req_valid;
  input wire [RSF_EP_W-1:0] req_peer;
  input wire [RSF_NUM_CLASSES-1:0] req_lane_valid;
  input wire [RSF_NUM_CLASSES-1:0] req_lane_sync;
  input wire [RSF_NUM_CLASSES*RSF_EPOCH_W-1:0] req_lane_epoch;
  input wire [RSF_NUM_CLASSES*RSF_SEQ_W-1:0] req_lane_backlog;
  input wire [RSF_NUM_CLASSES*RSF_SEQ_W-1:0] req_lane_next;
  input wire [RSF_NUM_CLASSES*RSF_SEQ_W-1:0] req_lane_end;
  input wire restart_valid;
  input wire [RSF_EP_W-1:0] restart_peer;
  input wire sent_valid;
  input wire [RSF_EP_W-1:0] sent_peer;
  input wire [RSF_NUM_CLASSES*RSF_SEQ_W-1:0] sent_limit;
  input wire [RSF_NUM_CLASSES-1:0] sent_resync;
  input wire sch_we;
  input wire [RSF_WIN_W-1:0] sch_win;
  input wire [RSF_SEQ_W-1:0] sch_limit;
  input wire [RSF_SEQ_W-1:0] sch_freed;
  input wire [DeficitW-1:0] sch_deficit;
  input wire sch_hint;
  input wire sch_wait;
  input wire [ReserveW-1:0] sch_add;
  input wire [ReserveW-1:0] sch_release;
  input wire [RSF_NUM_WIN-1:0] reclaim_mask;
  input wire [RSF_NUM_WIN*RSF_SEQ_W-1:0] rob_win_freed;
  output wire [RSF_NUM_WIN*RSF_SEQ_W-1:0] crd_win_limit;
  output wire [RSF_NUM_WIN-1:0] crd_win_synced;
  output wire [RSF_NUM_WIN*RSF_SEQ_W-1:0] crd_win_src_next;
  output wire crd_win_sync_valid;
  output wire [RSF_WIN_W-1:0] crd_win_sync_win;
  output wire [RSF_SEQ_W-1:0] crd_win_sync_seq;
  output wire [RSF_NUM_WIN*RSF_SEQ_W-1:0] win_qend;
  output wire [RSF_NUM_WIN*RSF_SEQ_W-1:0] win_end;
  output wire [RSF_NUM_WIN*RSF_SEQ_W-1:0] win_freed;
  output wire [RSF_NUM_WIN*RSF_SEQ_W-1:0] win_sent_limit;
  output wire [RSF_NUM_WIN*DeficitW-1:0] win_deficit;
  output wire [RSF_NUM_WIN*RSF_EPOCH_W-1:0] win_epoch;
  output wire [RSF_NUM_WIN-1:0] win_resync;
  output wire [RSF_NUM_WIN-1:0] win_ready;
  output wire [RSF_NUM_WIN-1:0] win_active;
  output wire [ReserveW-1:0] reserved;
  output wire [RSF_NUM_EP-1:0] dst_trigger;
  output wire dst_parity_err;
  output wire dst_tvec_err;


  // Request word: {resync_epoch, sync_epoch, end, qend, next}
  localparam integer ReqW = 3 * RSF_SEQ_W + 2 * RSF_EPOCH_W;

  // Main word: {epoch, deficit, freed_seen, limit}
  localparam integer MainW = 2 * RSF_SEQ_W + DeficitW + RSF_EPOCH_W;

  // Flags: {waiting, hint, resync, sync_pend, synced}
  localparam integer FlagW = 5;
  localparam integer FlagSynced = 0;
  localparam integer FlagPend = 1;
  localparam integer FlagResync = 2;
  localparam integer FlagHint = 3;
  localparam integer FlagWait = 4;

  wire [     RSF_NUM_WIN*ReqW-1:0] req_q;
  wire [    RSF_NUM_WIN*MainW-1:0] main_q;
  wire [    RSF_NUM_WIN*FlagW-1:0] flag_q;
  wire [RSF_NUM_WIN*RSF_SEQ_W-1:0] sent_q;
  wire [          RSF_NUM_WIN-1:0] win_err;
  wire [          RSF_NUM_WIN-1:0] sync_pend;

  // Request lanes
  wire [      RSF_NUM_CLASSES-1:0] lane_store;
  wire [      RSF_NUM_CLASSES-1:0] lane_sync_set;
  wire [      RSF_NUM_CLASSES-1:0] lane_resync_set;
  wire [      RSF_NUM_CLASSES-1:0] lane_cmp_err;

  // Sync engine
  wire                             sync_chosen;
  wire                             sync_defer;
  wire                             sync_requeue;
  wire                             sync_needed;
  wire [            RSF_SEQ_W-1:0] sync_rob_freed;
  wire [            RSF_SEQ_W-1:0] sync_full_limit;
  wire [            RSF_SEQ_W-1:0] defer_next_gap;
  wire [            RSF_SEQ_W-1:0] defer_limit_gap;
  wire                             defer_next_behind;
  wire                             defer_next_equal;
  wire [                      1:0] defer_cmp_err;
  wire [          RSF_NUM_WIN-1:0] sync_grant;
  wire [            RSF_WIN_W-1:0] sync_sel;
  wire                             sync_any;
  wire                             sync_arb_err;
  wire                             sync_cancel_sel;
  wire [    RSF_WIN_W+RSF_SEQ_W:0] sync_s1_q;
  wire [    RSF_WIN_W+RSF_SEQ_W:0] sync_s1_d;
  wire                             sync_s1_err;
  wire                             sync_apply;
  wire [            RSF_WIN_W-1:0] sync_win;
  wire [             ReserveW-1:0] sync_limit;
  wire [             ReserveW-1:0] sync_freed;
  wire [            RSF_SEQ_W-1:0] sync_next;
  wire [             ReserveW-1:0] sync_release;

  // Freed sweep
  wire [          RSF_NUM_WIN-1:0] freed_moved;
  wire [          RSF_NUM_WIN-1:0] reclaim_peer;
  wire [            RSF_WIN_W-1:0] sweep_pick;
  wire                             sweep_any;
  wire                             sweep_valid;
  wire                             sweep_arb_err;
  wire [            RSF_WIN_W-1:0] sweep_q;
  wire                             sweep_err;
  wire                             sweep_skip;
  wire [            RSF_SEQ_W-1:0] sweep_freed;
  wire [            RSF_SEQ_W-1:0] sweep_limit;
  wire [            RSF_SEQ_W-1:0] sweep_rob_freed;
  wire [            RSF_SEQ_W-1:0] sweep_gain;
  wire                             sweep_gain_behind;
  wire [            RSF_SEQ_W-1:0] sweep_held;
  wire [            RSF_SEQ_W-1:0] sweep_delta;
  wire [                      1:0] sweep_cmp_err;

  // Reserved space
  wire [             ReserveW-1:0] reserved_d;
  wire                             reserved_err;
  wire                             wake;
  reg  [             ReserveW-1:0] restart_release;

  // Comparator outputs we do not need at this site
  /* verilator lint_off UNUSEDSIGNAL */
  wire                             unused_defer_next_tv_done;
  wire                             unused_defer_limit_behind;
  wire                             unused_defer_limit_equal;
  wire                             unused_defer_limit_tv_done;
  wire [          RSF_NUM_WIN-1:0] unused_sweep_grant;
  wire                             unused_sweep_gain_equal;
  wire                             unused_sweep_gain_tv_done;
  wire                             unused_sweep_held_a_behind_b;
  wire                             unused_sweep_held_equal;
  wire                             unused_sweep_held_tv_done;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar c;
  genvar w;

  // request lanes
  generate
    for (c = 0; c < RSF_NUM_CLASSES; c = c + 1) begin : g_lane
      wire [  RSF_WIN_W-1:0] lane_win;
      wire [  RSF_SEQ_W-1:0] lane_limit;
      wire [RSF_EPOCH_W-1:0] lane_applied;
      wire [      FlagW-1:0] lane_flag;
      wire [  RSF_SEQ_W-1:0] lane_next;
      wire [RSF_EPOCH_W-1:0] lane_epoch;
      wire                   lane_on;
      wire                   lane_behind;
      wire                   lane_equal;
      wire                   lane_epoch_match;
      wire                   lane_synced;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [  RSF_SEQ_W-1:0] unused_diff;
      wire                   unused_done;
      /* verilator lint_on UNUSEDSIGNAL */

      assign lane_win = {req_peer, c[RSF_CLASS_W-1:0]};
      assign lane_limit = main_q[lane_win*MainW+:RSF_SEQ_W];
      assign lane_applied = main_q[lane_win*MainW+MainW-RSF_EPOCH_W+:RSF_EPOCH_W];
      assign lane_flag = flag_q[lane_win*FlagW+:FlagW];
      assign lane_next = req_lane_next[c*RSF_SEQ_W+:RSF_SEQ_W];
      assign lane_epoch = req_lane_epoch[c*RSF_EPOCH_W+:RSF_EPOCH_W];
      assign lane_on = req_valid && req_lane_valid[c];
      assign lane_synced = lane_flag[FlagSynced];
      assign lane_epoch_match = (lane_applied == lane_epoch);

      // next_seq beyond limit
      rsf_seqcmp_chk u_next_cmp (
          .clk       (clk),
          .rst_n     (rst_n),
          .lat       (lat),
          .use_valid (lane_on),
          .a         (lane_next),
          .b         (lane_limit),
          .diff      (unused_diff),
          .a_behind_b(lane_behind),
          .equal     (lane_equal),
          .tv_req    (tv_req),
          .err       (lane_cmp_err[c]),
          .tv_done   (unused_done)
      );

      // A normal request carrying an epoch the window did not apply is a
      // leftover from before the last sync, so we ignore it.
      assign lane_sync_set[c] = lane_on && req_lane_sync[c] && (!lane_synced || !lane_epoch_match);
      assign lane_store[c] = lane_on && (lane_sync_set[c] || !lane_synced || lane_epoch_match);
      assign lane_resync_set[c] = run && lane_on && !lane_sync_set[c] &&
          ((!lane_synced && !lane_flag[FlagPend]) ||
           (lane_synced && lane_epoch_match && !lane_behind && !lane_equal));
    end
  endgenerate

  // sync engine, one window per cycle
  rsf_rr_arb #(
      .N    (RSF_NUM_WIN),
      .IDX_W(RSF_WIN_W)
  ) u_sync_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .lat      (lat),
      .req      (sync_pend),
      .advance  (1'b1),
      .grant    (sync_grant),
      .grant_idx(sync_sel),
      .any      (sync_any),
      .err      (sync_arb_err)
  );

  // A restart of the peer in flight cancels the chosen sync. We also take
  // rob's freed of the picked window here, because deciding on the live value
  // in the apply cycle made the pulse depend on an input within the cycle.
  // An older freed only defers more, so it is safe.
  assign sync_cancel_sel = clear ||
      (restart_valid && (restart_peer == sync_sel[RSF_WIN_W-1:RSF_CLASS_W]));
  assign sync_s1_d = {
    sync_any && !sync_cancel_sel, sync_sel, rob_win_freed[sync_sel*RSF_SEQ_W+:RSF_SEQ_W]
  };

  rsf_preg #(
      .WIDTH(RSF_WIN_W + RSF_SEQ_W + 1)
  ) u_sync_s1 (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (sync_s1_d),
      .q    (sync_s1_q),
      .err  (sync_s1_err)
  );

  assign sync_win = sync_s1_q[RSF_SEQ_W+:RSF_WIN_W];
  assign sync_rob_freed = sync_s1_q[0+:RSF_SEQ_W];
  assign sync_chosen = sync_s1_q[RSF_WIN_W+RSF_SEQ_W] && !clear &&
      !(restart_valid && (restart_peer == sync_win[RSF_WIN_W-1:RSF_CLASS_W]));

  // A sync whose next_seq lies inside [freed, limit] of a synced window waits
  // until rob has freed up to it, so no cell in flight is lost. We put it back
  // on the pending list and look again on a later pick.
  assign sync_full_limit = main_q[sync_win*MainW+:RSF_SEQ_W];

  rsf_seqcmp_chk u_defer_next (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (lat),
      .use_valid (sync_chosen),
      .a         (sync_next),
      .b         (sync_rob_freed),
      .diff      (defer_next_gap),
      .a_behind_b(defer_next_behind),
      .equal     (defer_next_equal),
      .tv_req    (tv_req),
      .err       (defer_cmp_err[0]),
      .tv_done   (unused_defer_next_tv_done)
  );

  rsf_seqcmp_chk u_defer_limit (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (lat),
      .use_valid (sync_chosen),
      .a         (sync_full_limit),
      .b         (sync_rob_freed),
      .diff      (defer_limit_gap),
      .a_behind_b(unused_defer_limit_behind),
      .equal     (unused_defer_limit_equal),
      .tv_req    (tv_req),
      .err       (defer_cmp_err[1]),
      .tv_done   (unused_defer_limit_tv_done)
  );

  assign sync_defer = flag_q[sync_win*FlagW+FlagSynced] && !defer_next_behind && !defer_next_equal &&
                      (defer_next_gap <= defer_limit_gap);
  // A sync request that arrives while its window is applied sees the old
  // epoch and marks the window again. We drop that copy here, since its epoch
  // is the applied one by now.
  assign sync_needed = !flag_q[sync_win*FlagW+FlagSynced] ||
      (req_q[sync_win*ReqW+3*RSF_SEQ_W+:RSF_EPOCH_W] != main_q[sync_win*MainW+MainW-RSF_EPOCH_W+:RSF_EPOCH_W]);
  assign sync_apply = sync_chosen && sync_needed && !sync_defer;
  assign sync_requeue = sync_chosen && sync_needed && sync_defer;
  assign sync_limit = main_q[sync_win*MainW+:ReserveW];
  assign sync_freed = main_q[sync_win*MainW+RSF_SEQ_W+:ReserveW];
  assign sync_next = req_q[sync_win*ReqW+:RSF_SEQ_W];
  assign sync_release = sync_apply ? sync_limit - sync_freed : {ReserveW{1'b0}};

  assign crd_win_sync_valid = sync_apply;
  assign crd_win_sync_win = sync_win;
  assign crd_win_sync_seq = sync_next;

  // freed sweep, one moved window per cycle
  rsf_rr_arb #(
      .N    (RSF_NUM_WIN),
      .IDX_W(RSF_WIN_W)
  ) u_sweep_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .lat      (lat),
      .req      (freed_moved),
      .advance  (1'b1),
      .grant    (unused_sweep_grant),
      .grant_idx(sweep_pick),
      .any      (sweep_any),
      .err      (sweep_arb_err)
  );

  rsf_preg #(
      .WIDTH(RSF_WIN_W + 1)
  ) u_sweep (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({sweep_any, sweep_pick}),
      .q    ({sweep_valid, sweep_q}),
      .err  (sweep_err)
  );

  assign sweep_skip = !sweep_valid || clear ||
      (restart_valid && (restart_peer == sweep_q[RSF_WIN_W-1:RSF_CLASS_W])) || (sch_we && (sch_win == sweep_q)) || (sync_apply && (sync_win == sweep_q));
  assign sweep_limit = main_q[sweep_q*MainW+:RSF_SEQ_W];
  assign sweep_freed = main_q[sweep_q*MainW+RSF_SEQ_W+:RSF_SEQ_W];
  assign sweep_rob_freed = rob_win_freed[sweep_q*RSF_SEQ_W+:RSF_SEQ_W];

  rsf_seqcmp_chk u_sweep_gain (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (lat),
      .use_valid (!sweep_skip),
      .a         (sweep_rob_freed),
      .b         (sweep_freed),
      .diff      (sweep_gain),
      .a_behind_b(sweep_gain_behind),
      .equal     (unused_sweep_gain_equal),
      .tv_req    (tv_req),
      .err       (sweep_cmp_err[0]),
      .tv_done   (unused_sweep_gain_tv_done)
  );

  rsf_seqcmp_chk u_sweep_held (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (lat),
      .use_valid (!sweep_skip),
      .a         (sweep_limit),
      .b         (sweep_freed),
      .diff      (sweep_held),
      .a_behind_b(unused_sweep_held_a_behind_b),
      .equal     (unused_sweep_held_equal),
      .tv_req    (tv_req),
      .err       (sweep_cmp_err[1]),
      .tv_done   (unused_sweep_held_tv_done)
  );

  // Right after a sync rob may still show the old freed for a few cycles, so
  // we take only a forward step and never more than the window holds.
  assign sweep_delta = (sweep_skip || sweep_gain_behind) ? {RSF_SEQ_W{1'b0}} :
                       (sweep_gain < sweep_held) ? sweep_gain : sweep_held;

  // reserved space
  always @* begin : p_restart_release
    integer k;
    restart_release = {ReserveW{1'b0}};
    k = 0;
    if (restart_valid) begin
      for (k = 0; k < RSF_NUM_CLASSES; k = k + 1) begin
        restart_release = restart_release +
            main_q[(restart_peer*RSF_NUM_CLASSES+k)*MainW+:ReserveW] -
            main_q[(restart_peer*RSF_NUM_CLASSES+k)*MainW+RSF_SEQ_W+:ReserveW];
      end
    end
  end

  assign reserved_d = clear ? {ReserveW{1'b0}} :
      reserved + sch_add - sch_release - sync_release - sweep_delta[ReserveW-1:0] - restart_release;
  assign wake = (|sch_release) || (|sync_release) || (|sweep_delta) || (|restart_release);

  rsf_preg #(
      .WIDTH(ReserveW)
  ) u_reserved (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (reserved_d),
      .q    (reserved),
      .err  (reserved_err)
  );

  // window state
  generate
    for (w = 0; w < RSF_NUM_WIN; w = w + 1) begin : g_win
      localparam integer Class = w % RSF_NUM_CLASSES;
      localparam integer Peer = w / RSF_NUM_CLASSES;

      wire [     ReqW-1:0] req_word;
      wire [    MainW-1:0] main_word;
      wire [    FlagW-1:0] flag_word;
      wire                 lane_hit;
      wire                 restart_hit;
      wire                 sent_hit;
      wire                 sync_hit;
      wire                 sweep_hit;
      wire                 reclaim_hit;
      wire                 sch_hit;
      wire [RSF_SEQ_W-1:0] lane_next;
      wire [RSF_SEQ_W-1:0] lane_qend;
      wire [          2:0] errs;
      reg  [     ReqW-1:0] req_n;
      reg  [    MainW-1:0] main_n;
      reg  [    FlagW-1:0] flag_n;
      reg  [RSF_SEQ_W-1:0] sent_n;

      assign req_word = req_q[w*ReqW+:ReqW];
      assign main_word = main_q[w*MainW+:MainW];
      assign flag_word = flag_q[w*FlagW+:FlagW];

      assign lane_hit = req_valid && (req_peer == Peer[RSF_EP_W-1:0]);
      assign restart_hit = clear || (restart_valid && (restart_peer == Peer[RSF_EP_W-1:0]));
      assign sent_hit = sent_valid && (sent_peer == Peer[RSF_EP_W-1:0]);
      assign sync_hit = sync_apply && (sync_win == w[RSF_WIN_W-1:0]);
      assign reclaim_hit = reclaim_mask[w] && flag_word[FlagSynced] && !flag_word[FlagPend] &&
                           !flag_word[FlagResync] &&
                           (req_word[RSF_SEQ_W+:RSF_SEQ_W] == req_word[0+:RSF_SEQ_W]) &&
                           (main_word[0+:RSF_SEQ_W] != main_word[RSF_SEQ_W+:RSF_SEQ_W]);
      assign reclaim_peer[w] = reclaim_hit;
      assign sweep_hit = sweep_valid && (sweep_q == w[RSF_WIN_W-1:0]);
      assign freed_moved[w] = rob_win_freed[w*RSF_SEQ_W+:RSF_SEQ_W] != main_word[RSF_SEQ_W+:RSF_SEQ_W];
      assign sch_hit = sch_we && (sch_win == w[RSF_WIN_W-1:0]) && !sync_hit;
      assign lane_next = req_lane_next[Class*RSF_SEQ_W+:RSF_SEQ_W];
      assign lane_qend = lane_next + req_lane_backlog[Class*RSF_SEQ_W+:RSF_SEQ_W];

      always @* begin
        req_n  = req_word;
        main_n = main_word;
        flag_n = flag_word;
        sent_n = sent_q[w*RSF_SEQ_W+:RSF_SEQ_W];

        if (wake) begin
          flag_n[FlagWait] = 1'b0;
        end

        // pulled by the sync engine
        if (sync_any && sync_grant[w]) begin
          flag_n[FlagPend] = 1'b0;
        end

        if (sync_requeue && (sync_win == w[RSF_WIN_W-1:0])) begin
          flag_n[FlagPend] = 1'b1;
        end

        // idle credit reclaim
        if (reclaim_hit) begin
          flag_n[FlagResync] = 1'b1;
          req_n[3*RSF_SEQ_W+RSF_EPOCH_W+:RSF_EPOCH_W] = main_word[MainW-1-:RSF_EPOCH_W];
        end

        // request from the peer
        if (lane_hit && lane_store[Class]) begin
          req_n[0+:RSF_SEQ_W] = lane_next;
          req_n[RSF_SEQ_W+:RSF_SEQ_W] = lane_qend;
          req_n[2*RSF_SEQ_W+:RSF_SEQ_W] = req_lane_end[Class*RSF_SEQ_W+:RSF_SEQ_W];
          flag_n[FlagHint] = 1'b1;
        end
        if (lane_hit && lane_sync_set[Class]) begin
          req_n[3*RSF_SEQ_W+:RSF_EPOCH_W] = req_lane_epoch[Class*RSF_EPOCH_W+:RSF_EPOCH_W];
          flag_n[FlagPend] = 1'b1;
        end

        // freed sweep
        if (sweep_hit) begin
          main_n[RSF_SEQ_W+:RSF_SEQ_W] = main_word[RSF_SEQ_W+:RSF_SEQ_W] + sweep_delta;
        end

        // scheduler visit
        if (sch_hit) begin
          main_n[0+:RSF_SEQ_W] = sch_limit;
          main_n[RSF_SEQ_W+:RSF_SEQ_W] = sch_freed;
          main_n[2*RSF_SEQ_W+:DeficitW] = sch_deficit;
          flag_n[FlagHint] = sch_hint || (lane_hit && lane_store[Class]);
          flag_n[FlagWait] = sch_wait && !wake;
        end

        // control cell taken by spr
        if (sent_hit) begin
          sent_n = sent_limit[Class*RSF_SEQ_W+:RSF_SEQ_W];
          if (sent_resync[Class]) begin
            flag_n[FlagResync] = 1'b0;
          end
        end
        if (lane_hit && lane_resync_set[Class]) begin
          flag_n[FlagResync] = 1'b1;
          req_n[3*RSF_SEQ_W+RSF_EPOCH_W+:RSF_EPOCH_W] =
              req_lane_epoch[Class*RSF_EPOCH_W+:RSF_EPOCH_W];
        end

        // sync applied, limit = freed = next_seq
        if (sync_hit) begin
          main_n = {
            req_word[3*RSF_SEQ_W+:RSF_EPOCH_W],
            {DeficitW{1'b0}},
            req_word[0+:RSF_SEQ_W],
            req_word[0+:RSF_SEQ_W]
          };
          flag_n[FlagSynced] = 1'b1;
          flag_n[FlagResync] = 1'b0;
          flag_n[FlagHint] = 1'b1;
          flag_n[FlagWait] = 1'b0;
        end

        // unsynced windows hold no reserved space
        if (restart_hit) begin
          flag_n = {FlagW{1'b0}};
          main_n[RSF_SEQ_W+:RSF_SEQ_W] = main_word[0+:RSF_SEQ_W];
        end
      end

      rsf_preg #(
          .WIDTH(ReqW)
      ) u_req (
          .clk  (clk),
          .rst_n(rst_n),
          .lat  (lat),
          .en   (1'b1),
          .d    (req_n),
          .q    (req_q[w*ReqW+:ReqW]),
          .err  (errs[0])
      );

      rsf_preg #(
          .WIDTH(MainW + FlagW)
      ) u_main (
          .clk  (clk),
          .rst_n(rst_n),
          .lat  (lat),
          .en   (1'b1),
          .d    ({flag_n, main_n}),
          .q    ({flag_q[w*FlagW+:FlagW], main_q[w*MainW+:MainW]}),
          .err  (errs[1])
      );

      rsf_preg #(
          .WIDTH(RSF_SEQ_W)
      ) u_sent (
          .clk  (clk),
          .rst_n(rst_n),
          .lat  (lat),
          .en   (1'b1),
          .d    (sent_n),
          .q    (sent_q[w*RSF_SEQ_W+:RSF_SEQ_W]),
          .err  (errs[2])
      );

      assign win_err[w] = |errs;

      // outputs
      assign crd_win_limit[w*RSF_SEQ_W+:RSF_SEQ_W] = main_word[0+:RSF_SEQ_W];
      assign crd_win_synced[w] = flag_word[FlagSynced];
      assign crd_win_src_next[w*RSF_SEQ_W+:RSF_SEQ_W] = req_word[0+:RSF_SEQ_W];
      assign win_qend[w*RSF_SEQ_W+:RSF_SEQ_W] = req_word[RSF_SEQ_W+:RSF_SEQ_W];
      assign win_end[w*RSF_SEQ_W+:RSF_SEQ_W] = req_word[2*RSF_SEQ_W+:RSF_SEQ_W];
      assign win_freed[w*RSF_SEQ_W+:RSF_SEQ_W] = main_word[RSF_SEQ_W+:RSF_SEQ_W];
      assign win_sent_limit[w*RSF_SEQ_W+:RSF_SEQ_W] = sent_q[w*RSF_SEQ_W+:RSF_SEQ_W];
      assign win_deficit[w*DeficitW+:DeficitW] = main_word[2*RSF_SEQ_W+:DeficitW];
      assign win_epoch[w*RSF_EPOCH_W+:RSF_EPOCH_W] = flag_word[FlagResync] ?
          req_word[3*RSF_SEQ_W+RSF_EPOCH_W+:RSF_EPOCH_W] : main_word[MainW-1-:RSF_EPOCH_W];
      assign win_resync[w] = flag_word[FlagResync];
      assign sync_pend[w] = flag_word[FlagPend];
      assign win_active[w] = flag_word[FlagSynced] && !flag_word[FlagPend];
      assign win_ready[w] = win_active[w] && flag_word[FlagHint] && !flag_word[FlagWait];
    end
  endgenerate

  // message triggers per peer
  generate
    for (w = 0; w < RSF_NUM_EP; w = w + 1) begin : g_trigger
      assign dst_trigger[w] = (req_valid && (req_peer == w[RSF_EP_W-1:0]) && (|lane_resync_set)) ||
                              (sync_apply && (sync_win[RSF_WIN_W-1:RSF_CLASS_W] == w[RSF_EP_W-1:0])) ||
                              (|reclaim_peer[w*RSF_NUM_CLASSES+:RSF_NUM_CLASSES]);
    end
  endgenerate

  assign dst_parity_err = (|win_err) | sync_arb_err | sync_s1_err | sweep_err | sweep_arb_err | reserved_err;
  assign dst_tvec_err = (|lane_cmp_err) | (|sweep_cmp_err) | (|defer_cmp_err);

endmodule
