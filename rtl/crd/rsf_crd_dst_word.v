// One window of the destination peer word: its fields, the rules by which
// the compute stage changes it, and what is sent from the written word. The
// pipeline has one copy per class. The rules for request lanes are those of
// the interface specification, "Sync epochs", and a grant visit only applies
// what rsf_crd_grant decided.
module rsf_crd_dst_word (
    clk,
    rst_n,
    lat,
    tv_req,
    run,
    s2_valid,
    s2_op,
    s2_arg,
    s2_cur,
    s2_gc,
    sync_busy,
    visit_cells,
    visit_completion,
    visit_deficit,
    visit_demand,
    cur_demand,
    s2_new,
    s2_upd,
    cur_limit,
    cur_freed,
    cur_end,
    cur_next,
    cur_backlog,
    cur_deficit,
    visit_ok,
    visit_done,
    grant_check,
    sync_claim,
    sync_start,
    sync_seq,
    sync_epoch_rob,
    sync_held,
    res_add,
    res_release,
    retry_mark,
    retry_seen,
    s2_trigger,
    s2_push,
    s2_resync,
    s3_word,
    upd_limit,
    upd_next,
    upd_synced,
    s3_lane,
    tvec_err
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
  localparam integer BacklogLo = 60;
  localparam integer EndLo = 72;
  localparam integer PendBit = 84;
  localparam integer PendEpochLo = 85;
  localparam integer KeptBit = 88;
  localparam integer ReqWordW = 41;
  localparam integer WordW = GrantWordW + ReqWordW;

  // Request lane: {valid, sync, epoch, backlog, next, end}
  localparam integer LaneW = 2 + RSF_EPOCH_W + 3 * RSF_SEQ_W;
  localparam integer ArgW = LaneW;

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

  input wire clk;
  input wire rst_n;
  input wire lat;
  input wire tv_req;
  input wire run;
  input wire s2_valid;
  input wire [2:0] s2_op;
  input wire [ArgW-1:0] s2_arg;
  input wire [WordW-1:0] s2_cur;
  input wire s2_gc;
  input wire sync_busy;
  input wire [GrantW-1:0] visit_cells;
  input wire visit_completion;
  input wire [DeficitW-1:0] visit_deficit;
  input wire visit_demand;
  input wire cur_demand;
  output reg [WordW-1:0] s2_new;
  output wire s2_upd;
  output wire [RSF_SEQ_W-1:0] cur_limit;
  output wire [RSF_SEQ_W-1:0] cur_freed;
  output wire [RSF_SEQ_W-1:0] cur_end;
  output wire [RSF_SEQ_W-1:0] cur_next;
  output wire [RSF_SEQ_W-1:0] cur_backlog;
  output wire [DeficitW-1:0] cur_deficit;
  output wire visit_ok;
  output wire visit_done;
  output wire grant_check;
  output wire sync_claim;
  output wire sync_start;
  output wire [RSF_SEQ_W-1:0] sync_seq;
  output wire [RSF_EPOCH_W-1:0] sync_epoch_rob;
  output wire [ResW-1:0] sync_held;
  output reg [ResW-1:0] res_add;
  output reg [ResW-1:0] res_release;
  output wire retry_mark;
  output wire retry_seen;
  output reg s2_trigger;
  output reg s2_push;
  output reg s2_resync;
  input wire [WordW-1:0] s3_word;
  output wire [RSF_SEQ_W-1:0] upd_limit;
  output wire [RSF_SEQ_W-1:0] upd_next;
  output wire upd_synced;
  output wire [GntW-1:0] s3_lane;
  output wire tvec_err;

  wire [  RSF_SEQ_W-1:0] held;
  wire [RSF_EPOCH_W-1:0] cur_epoch;
  wire                   cur_synced;
  wire [RSF_EPOCH_W-1:0] cur_rob_epoch;
  wire [            2:0] cur_unsent;
  wire                   cur_resync;
  wire                   cur_pend;
  wire [RSF_EPOCH_W-1:0] cur_pend_epoch;
  wire                   cur_kept;
  wire                   lane_on;
  wire                   lane_sync;
  wire [RSF_EPOCH_W-1:0] lane_epoch;
  wire [  RSF_SEQ_W-1:0] lane_backlog;
  wire [  RSF_SEQ_W-1:0] lane_next;
  wire [  RSF_SEQ_W-1:0] lane_end;
  wire                   lane_epoch_match;
  wire                   lane_sync_req;
  wire [  RSF_SEQ_W-1:0] sync_next;
  wire [RSF_EPOCH_W-1:0] sync_epoch;
  wire [  RSF_SEQ_W-1:0] next_gap;
  wire                   next_behind;
  wire                   next_equal;
  wire [  RSF_SEQ_W-1:0] limit_gap;
  wire                   ahead_behind;
  wire                   ahead_equal;
  wire                   ahead;
  wire [  RSF_SEQ_W-1:0] gain;
  wire                   gain_behind;
  wire                   defer;
  wire [  RSF_SEQ_W-1:0] free_seq;
  wire [RSF_EPOCH_W-1:0] free_epoch;
  wire [       GrantW:0] unsent_sum;
  reg                    do_apply;
  reg                    do_drop;
  reg                    need_retry;
  wire [            3:0] cmp_err;

  // Comparator outputs we do not need at this site
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   unused_held_behind;
  wire                   unused_held_equal;
  wire                   unused_gain_equal;
  wire [            3:0] unused_tv_done;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cur_limit = s2_cur[LimitLo+:RSF_SEQ_W];
  assign cur_freed = s2_cur[FreedLo+:RSF_SEQ_W];
  assign cur_epoch = s2_cur[EpochLo+:RSF_EPOCH_W];
  assign cur_synced = s2_cur[SyncedBit];
  assign cur_deficit = s2_cur[DeficitLo+:DeficitW];
  assign cur_rob_epoch = s2_cur[RobEpochLo+:RSF_EPOCH_W];
  assign cur_unsent = s2_cur[UnsentLo+:3];
  assign cur_resync = s2_cur[ResyncBit];
  assign cur_next = s2_cur[NextLo+:RSF_SEQ_W];
  assign cur_end = s2_cur[EndLo+:RSF_SEQ_W];
  assign cur_backlog = s2_cur[BacklogLo+:RSF_SEQ_W];
  assign cur_pend = s2_cur[PendBit];
  assign cur_pend_epoch = s2_cur[PendEpochLo+:RSF_EPOCH_W];
  assign cur_kept = s2_cur[KeptBit];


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
        res_release = held[ResW-1:0];
      end
      OpLane: begin
        if (lane_on && lane_sync_req) begin
          s2_new[NextLo+:RSF_SEQ_W] = lane_next;
          s2_new[BacklogLo+:RSF_SEQ_W] = lane_backlog;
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
            s2_new[BacklogLo+:RSF_SEQ_W] = lane_backlog;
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
          if (run && cur_synced && !cur_pend && !cur_resync && (cur_backlog == {RSF_SEQ_W{1'b0}}) &&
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

  assign grant_check = s2_valid && ((s2_op == OpVisit) || (s2_op == OpFree) || (s2_op == OpScan));
  assign visit_done = s2_valid && (s2_op == OpVisit);
  assign retry_mark = s2_valid && need_retry;
  assign retry_seen = s2_valid && (s2_op == OpRetry);

  // A request lane that would apply its sync now. Of the lanes of one
  // control cell only the lowest such class may, because rob takes one sync
  // at a time, and the others are parked.
  assign sync_claim = s2_valid && lane_on && lane_sync_req && !defer;

  // sync or hand-back toward rob
  assign sync_start = s2_valid && (do_apply || do_drop);
  assign sync_seq = do_apply ? sync_next : cur_limit;
  assign sync_epoch_rob = cur_rob_epoch + 1'b1;
  assign sync_held = held[ResW-1:0];

  // window update toward rob, from the write-back flops
  assign upd_limit = s3_word[LimitLo+:RSF_SEQ_W];
  assign upd_next = s3_word[NextLo+:RSF_SEQ_W];
  assign upd_synced = s3_word[SyncedBit];

  // grant lane of the written word
  assign s3_lane = {
    s3_word[SyncedBit] || s3_word[ResyncBit],
    s3_word[ResyncBit],
    s3_word[ResyncBit] ? s3_word[ResyncEpochLo+:RSF_EPOCH_W] : s3_word[EpochLo+:RSF_EPOCH_W],
    s3_word[LimitLo+:RSF_SEQ_W]
  };

  assign tvec_err = |cmp_err;

endmodule
