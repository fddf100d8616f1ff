// Rules of one flow word in the compute stage of the source pipeline. The
// pipeline keeps one copy per class, so a control cell updates all four flows
// of its peer in one pass. A copy whose hit is low passes its word through.
module rsf_crd_src_flow (
    clk,
    rst_n,
    lat,
    tv_req,
    run,
    valid,
    op,
    hit,
    credit,
    removed,
    fresh,
    cur,
    ing_arg,
    gnt,
    new_word,
    fresh_n,
    go_ok,
    trigger,
    cur_next,
    charge_len,
    tvec_err
);

  // The shared include files hold constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  `include "rsf_cell.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Flow word
  localparam integer LimitLo = 0;
  localparam integer NextLo = 12;
  localparam integer EpochLo = 24;
  localparam integer SyncedBit = 27;
  localparam integer BacklogLo = 28;
  localparam integer HeadLenLo = 40;
  localparam integer HeadSchedBit = 46;
  localparam integer BusyBit = 47;
  localparam integer NextLenLo = 48;
  localparam integer AheadBit = 54;
  localparam integer WordW = 55;

  // Grant lane: {valid, resync, epoch, limit}
  localparam integer GntW = 2 + RSF_EPOCH_W + RSF_SEQ_W;

  // VOQ update: {head_new, next_len, head_sched, head_len, cells}
  localparam integer IngW = 2 + 2 * RSF_SIZE_W + RSF_VOQ_CNT_W;

  // same codes as in rsf_crd_src_arb
  localparam [2:0] OpInit = 3'd0;
  localparam [2:0] OpGo = 3'd1;
  localparam [2:0] OpIng = 3'd2;
  localparam [2:0] OpGrant = 3'd3;
  localparam [2:0] OpUnsync = 3'd4;
  localparam [2:0] OpClear = 3'd5;

  input wire clk;
  input wire rst_n;
  input wire lat;
  input wire tv_req;
  input wire run;
  input wire valid;
  input wire [2:0] op;
  input wire hit;
  input wire credit;
  input wire removed;
  input wire fresh;
  input wire [WordW-1:0] cur;
  input wire [IngW-1:0] ing_arg;
  input wire [GntW-1:0] gnt;
  output wire [WordW-1:0] new_word;
  output wire fresh_n;
  output wire go_ok;
  output wire trigger;
  output wire [RSF_SEQ_W-1:0] cur_next;
  output wire [RSF_SIZE_W-1:0] charge_len;
  output wire tvec_err;

  wire [    RSF_SEQ_W-1:0] cur_limit;
  wire [  RSF_EPOCH_W-1:0] cur_epoch;
  wire                     cur_synced;
  wire [RSF_VOQ_CNT_W-1:0] cur_backlog;
  wire [   RSF_SIZE_W-1:0] cur_head_len;
  wire                     cur_head_sched;
  wire                     cur_busy;
  wire [   RSF_SIZE_W-1:0] cur_next_len;
  wire                     cur_ahead;
  wire                     chargeable;
  wire [   RSF_SIZE_W-1:0] upd_next_len;
  wire                     pkt_done;
  wire                     serve;
  wire [    RSF_SEQ_W-1:0] credit_diff;
  wire                     credit_behind;
  wire                     covers;
  wire                     gnt_valid;
  wire                     gnt_resync;
  wire [  RSF_EPOCH_W-1:0] gnt_epoch;
  wire [    RSF_SEQ_W-1:0] gnt_limit;
  wire                     gnt_epoch_match;
  wire                     gnt_behind;
  wire [              1:0] cmp_err;
  reg  [        WordW-1:0] word_n;
  reg                      fresh_d;
  reg                      ok;
  reg                      kick;

  // Comparator outputs we do not need at this site
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     unused_credit_equal;
  wire                     unused_gnt_equal;
  wire [    RSF_SEQ_W-1:0] unused_gnt_diff;
  wire [              1:0] unused_tv_done;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cur_limit = cur[LimitLo+:RSF_SEQ_W];
  assign cur_next = cur[NextLo+:RSF_SEQ_W];
  assign cur_epoch = cur[EpochLo+:RSF_EPOCH_W];
  assign cur_synced = cur[SyncedBit];
  assign cur_backlog = cur[BacklogLo+:RSF_VOQ_CNT_W];
  assign cur_head_len = cur[HeadLenLo+:RSF_SIZE_W];
  assign cur_head_sched = cur[HeadSchedBit];
  assign cur_busy = cur[BusyBit];
  assign cur_next_len = cur[NextLenLo+:RSF_SIZE_W];
  assign cur_ahead = cur[AheadBit];

  // A flow keeps its credit service while a credit packet is at its head or
  // in progress, whatever the class's mode is now, so packets queued before
  // a change to scheduled still leave as credit packets.
  assign serve = credit || cur_busy || ((cur_head_len != {RSF_SIZE_W{1'b0}}) && !cur_head_sched);

  // A busy flow is charged for the packet behind its head, once, as soon as
  // ing has told us its length.
  assign charge_len = cur_busy ? cur_next_len : cur_head_len;
  assign chargeable = cur_busy ? (!cur_ahead && (cur_next_len != {RSF_SIZE_W{1'b0}})) :
                      (fresh && (cur_head_len != {RSF_SIZE_W{1'b0}}) && !cur_head_sched);

  // credit left against the packet to charge
  rsf_seqcmp_chk u_credit_cmp (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (lat),
      .use_valid (valid && hit && (op == OpGo)),
      .a         (cur_limit),
      .b         (cur_next),
      .diff      (credit_diff),
      .a_behind_b(credit_behind),
      .equal     (unused_credit_equal),
      .tv_req    (tv_req),
      .err       (cmp_err[0]),
      .tv_done   (unused_tv_done[0])
  );

  assign covers = !credit_behind &&
                  (credit_diff >= {{(RSF_SEQ_W - RSF_SIZE_W) {1'b0}}, charge_len});

  // grant lane against the limit held
  assign gnt_valid = gnt[GntW-1];
  assign gnt_resync = gnt[GntW-2];
  assign gnt_epoch = gnt[RSF_SEQ_W+:RSF_EPOCH_W];
  assign gnt_limit = gnt[RSF_SEQ_W-1:0];
  assign gnt_epoch_match = (gnt_epoch == cur_epoch);

  rsf_seqcmp_chk u_grant_cmp (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (lat),
      .use_valid (valid && hit && (op == OpGrant)),
      .a         (gnt_limit),
      .b         (cur_limit),
      .diff      (unused_gnt_diff),
      .a_behind_b(gnt_behind),
      .equal     (unused_gnt_equal),
      .tv_req    (tv_req),
      .err       (cmp_err[1]),
      .tv_done   (unused_tv_done[1])
  );

  // The packet in progress has left once ing reports a new head packet or
  // an empty queue.
  assign pkt_done = cur_busy &&
                    (ing_arg[IngW-1] || (ing_arg[RSF_VOQ_CNT_W+:RSF_SIZE_W] == {RSF_SIZE_W{1'b0}}));
  assign upd_next_len = ing_arg[RSF_VOQ_CNT_W+RSF_SIZE_W+1+:RSF_SIZE_W];

  // new flow word
  always @* begin
    word_n  = cur;
    fresh_d = fresh;
    ok      = 1'b0;
    kick    = 1'b0;
    case (op)
      OpInit: begin
        fresh_d = 1'b0;
      end
      OpGo: begin
        ok = run && cur_synced && chargeable && covers && !removed;
        if (ok) begin
          word_n[NextLo+:RSF_SEQ_W] = cur_next + {{(RSF_SEQ_W - RSF_SIZE_W) {1'b0}}, charge_len};
          word_n[BusyBit] = 1'b1;
          word_n[AheadBit] = cur_busy;
          fresh_d = 1'b0;
        end
      end
      OpIng: begin
        word_n[BacklogLo+:RSF_VOQ_CNT_W] = ing_arg[0+:RSF_VOQ_CNT_W];
        word_n[HeadLenLo+:RSF_SIZE_W] = ing_arg[RSF_VOQ_CNT_W+:RSF_SIZE_W];
        word_n[HeadSchedBit] = ing_arg[RSF_VOQ_CNT_W+RSF_SIZE_W];
        if (ing_arg[IngW-1] || (upd_next_len != {RSF_SIZE_W{1'b0}})) begin
          word_n[NextLenLo+:RSF_SIZE_W] = upd_next_len;
        end
        if (ing_arg[IngW-1]) begin
          fresh_d = 1'b1;
        end
        kick = (cur_backlog == {RSF_VOQ_CNT_W{1'b0}}) &&
               (ing_arg[0+:RSF_VOQ_CNT_W] != {RSF_VOQ_CNT_W{1'b0}});

        // The new head was charged ahead and is now the packet in progress.
        // A flow that lost its sync moves to its next epoch only after the
        // last packet it has charged, so its sync request reports the final
        // next_seq.
        if (pkt_done && cur_ahead && ing_arg[IngW-1]) begin
          word_n[AheadBit] = 1'b0;
          fresh_d = 1'b0;
        end else if (pkt_done) begin
          word_n[BusyBit]  = 1'b0;
          word_n[AheadBit] = 1'b0;
          if (!cur_synced) begin
            word_n[EpochLo+:RSF_EPOCH_W] = cur_epoch + 1'b1;
            kick = 1'b1;
          end
        end
      end
      OpGrant: begin
        // Grants that reach us during the quiet period were sent to our
        // previous life, so we ignore them.
        // A resync that echoes the epoch of an unsynced flow means the
        // window refused that sync, so the flow moves on to a new epoch.
        // While a packet is in progress, grants wait for its end.
        if (run && serve && gnt_valid && gnt_epoch_match) begin
          if (gnt_resync) begin
            word_n[SyncedBit] = 1'b0;
            word_n[LimitLo+:RSF_SEQ_W] = cur_next;
            if (!cur_busy) begin
              word_n[EpochLo+:RSF_EPOCH_W] = cur_epoch + 1'b1;
              kick = 1'b1;
            end
          end else if (!cur_synced && cur_busy) begin
            word_n = cur;
          end else if (!cur_synced) begin
            word_n[SyncedBit] = 1'b1;
            word_n[LimitLo+:RSF_SEQ_W] = gnt_limit;
          end else if (!gnt_behind) begin
            word_n[LimitLo+:RSF_SEQ_W] = gnt_limit;
          end
        end
      end
      OpUnsync: begin
        if (cur_synced) begin
          word_n[SyncedBit] = 1'b0;
          word_n[LimitLo+:RSF_SEQ_W] = cur_next;
          if (!cur_busy) begin
            word_n[EpochLo+:RSF_EPOCH_W] = cur_epoch + 1'b1;
            kick = 1'b1;
          end
        end
      end
      OpClear: begin
        if (cur_synced || cur_busy) begin
          word_n[SyncedBit] = 1'b0;
          word_n[EpochLo+:RSF_EPOCH_W] = cur_epoch + 1'b1;
          word_n[LimitLo+:RSF_SEQ_W] = cur_next;
          word_n[BusyBit] = 1'b0;
          word_n[AheadBit] = 1'b0;
        end
      end
      default: begin
      end
    endcase
  end

  assign new_word = hit ? word_n : cur;
  assign fresh_n  = hit ? fresh_d : fresh;
  assign go_ok    = hit && ok;
  assign trigger  = valid && hit && kick;
  assign tvec_err = |cmp_err;

endmodule
