// Request arbiter of the destination pipeline. Scans and frees come first,
// then sync retries, peer unsyncs, control cells, the reclaim scan,
// scheduler visits and the refresh. A control cell takes one slot for all
// its request lanes. Frees wait in a short queue because rob does not wait,
// and windows that wait for the single outstanding sync are marked here and
// retried one at a time. Requests that can change what rob sees of a window
// wait while the window update queue has no room for them.
module rsf_crd_dst_arb (
    clk,
    rst_n,
    lat,
    clear,
    unsync_mask,
    forget_mask,
    lane_valid,
    lane_peer,
    lane_bits,
    lane_done,
    rob_free_valid,
    rob_free_win,
    rob_free_seq,
    rob_free_epoch,
    free_overflow,
    reclaim_fire,
    reclaim_all,
    pick_valid,
    pick_win,
    pick_cont,
    pick_take,
    sync_busy,
    upd_room,
    refresh_turn,
    refresh_idx,
    retry_mark,
    retry_mark_peer,
    retry_seen,
    scan_active,
    scan_init,
    idle_slot,
    s0_d,
    parity_err
);

  // The shared include files hold constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  `include "rsf_cell.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Request lane: {valid, sync, epoch, backlog, next, end}
  localparam integer LaneW = 2 + RSF_EPOCH_W + 3 * RSF_SEQ_W;

  // same codes as in rsf_crd_dst
  localparam [2:0] OpInit = 3'd0;
  localparam [2:0] OpLane = 3'd1;
  localparam [2:0] OpFree = 3'd2;
  localparam [2:0] OpVisit = 3'd3;
  localparam [2:0] OpRetry = 3'd4;
  localparam [2:0] OpUnsync = 3'd5;
  localparam [2:0] OpClear = 3'd6;
  localparam [2:0] OpScan = 3'd7;

  // The payload holds the four lanes of a control cell, or the argument of
  // any other request in its low bits.
  localparam integer PayloadW = RSF_NUM_CLASSES * LaneW;
  localparam integer ReqStageW = 1 + 3 + RSF_WIN_W + PayloadW;

  input wire clk;
  input wire rst_n;
  input wire lat;
  input wire clear;
  input wire [RSF_NUM_EP-1:0] unsync_mask;
  input wire [RSF_NUM_EP-1:0] forget_mask;
  input wire lane_valid;
  input wire [RSF_EP_W-1:0] lane_peer;
  input wire [RSF_NUM_CLASSES*LaneW-1:0] lane_bits;
  output wire lane_done;
  input wire rob_free_valid;
  input wire [RSF_WIN_W-1:0] rob_free_win;
  input wire [RSF_SEQ_W-1:0] rob_free_seq;
  input wire [RSF_EPOCH_W-1:0] rob_free_epoch;
  output wire free_overflow;
  input wire reclaim_fire;
  input wire reclaim_all;
  input wire pick_valid;
  input wire [RSF_WIN_W-1:0] pick_win;
  input wire pick_cont;
  output wire pick_take;
  input wire sync_busy;
  input wire upd_room;
  input wire refresh_turn;
  input wire [RSF_WIN_W-1:0] refresh_idx;
  input wire [RSF_NUM_CLASSES-1:0] retry_mark;
  input wire [RSF_EP_W-1:0] retry_mark_peer;
  input wire retry_seen;
  output wire scan_active;
  output wire scan_init;
  output reg idle_slot;
  output reg [ReqStageW-1:0] s0_d;
  output wire parity_err;

  wire [                      RSF_WIN_W-1:0] scan_idx;
  wire                                       unsync_active;
  wire [                      RSF_WIN_W-1:0] unsync_idx;
  wire                                       unsync_forget;
  reg                                        lane_any;
  wire                                       lane_ready;
  wire                                       lane_go;
  wire [                      RSF_WIN_W+1:0] reclaim_q;
  reg  [                      RSF_WIN_W+1:0] reclaim_d;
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
  wire                                       free_first;
  wire                                       free_push;
  reg                                        take_scan;
  reg                                        take_free;
  reg                                        take_retry;
  reg                                        take_unsync;
  reg                                        take_lane;
  reg                                        take_reclaim;
  reg                                        take_visit;
  reg                                        take_refresh;
  wire [                                5:0] reg_err;

  // Outputs of shared primitives we do not need here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                    RSF_NUM_WIN-1:0] retry_onehot;
  wire                                       unused_lane_ready;
  wire [                    RSF_CLASS_W-1:0] unused_lane_pick;
  wire [                          LaneW-1:0] unused_lane_sel;
  wire                                       unused_lane_done;
  /* verilator lint_on UNUSEDSIGNAL */

  // The feed gives only the scan and the unsyncs here, because this pipeline
  // takes the lanes of a control cell together.
  rsf_crd_feed #(
      .LANE_W(LaneW)
  ) u_feed (
      .clk          (clk),
      .rst_n        (rst_n),
      .lat          (lat),
      .clear        (clear),
      .unsync_mask  (unsync_mask),
      .forget_mask  (forget_mask),
      .lane_valid   (1'b0),
      .lane_bits    ({PayloadW{1'b0}}),
      .take_scan    (take_scan),
      .take_unsync  (take_unsync),
      .take_lane    (1'b0),
      .scan_active  (scan_active),
      .scan_init    (scan_init),
      .scan_idx     (scan_idx),
      .unsync_active(unsync_active),
      .unsync_idx   (unsync_idx),
      .unsync_forget(unsync_forget),
      .lane_ready   (unused_lane_ready),
      .lane_pick    (unused_lane_pick),
      .lane_sel     (unused_lane_sel),
      .lane_done    (unused_lane_done),
      .parity_err   (reg_err[0])
  );

  // A cell whose lanes are all empty is released without a slot.
  always @* begin : p_lane_any
    integer k;
    lane_any = 1'b0;
    for (k = 0; k < RSF_NUM_CLASSES; k = k + 1) begin
      lane_any = lane_any | lane_bits[k*LaneW+LaneW-1];
    end
  end

  assign lane_ready = lane_valid && lane_any;
  assign lane_go = lane_ready && upd_room;
  assign lane_done = lane_valid && (!lane_any || take_lane);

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
  // A free that comes during a disable or the scan after it is dropped. The
  // scan holds every slot for up to 64 cycles, and it returns each window's
  // reservation and moves the window to a new rob epoch anyway.
  rsf_fifo #(
      .WIDTH(RSF_WIN_W + RSF_SEQ_W + RSF_EPOCH_W),
      .DEPTH(4),
      .CNT_W(3)
  ) u_free_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .push (free_push),
      .wdata({rob_free_win, rob_free_epoch, rob_free_seq}),
      .pop  (take_free),
      .rdata(free_head),
      .full (free_full),
      .empty(free_empty),
      .count(free_count),
      .err  (reg_err[3])
  );

  assign free_push = rob_free_valid && !clear && !scan_active;
  assign free_overflow = free_push && free_full;
  assign free_first = !lane_go || free_turn_q || (free_count >= 3'd3);

  rsf_preg #(
      .WIDTH(1)
  ) u_free_turn (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (lane_go && !free_empty && (take_free || take_lane)),
      .d    (take_lane),
      .q    (free_turn_q),
      .err  (reg_err[4])
  );

  // Arbiter. A scan that waits for room in the update queue lets only frees
  // pass, so the words of a disable are still unsynced in index order.
  always @* begin
    take_scan = scan_active && (scan_init || upd_room);
    take_free = !take_scan && !free_empty && free_first;
    take_retry = !scan_active && !take_free && retry_ready && upd_room;
    take_unsync = !scan_active && !take_free && !take_retry && unsync_active && upd_room;
    take_lane = !scan_active && !take_free && !take_retry && !take_unsync && lane_go;
    take_reclaim = !scan_active && !take_free && !take_retry && !take_unsync && !take_lane &&
                   reclaim_q[RSF_WIN_W+1] && upd_room;
    take_visit   = !scan_active && !take_free && !take_retry && !take_unsync && !take_lane &&
                   !take_reclaim && pick_valid && upd_room;
    idle_slot = !take_scan && !take_free && !take_retry && !take_unsync && !take_lane &&
                   !take_reclaim && !take_visit;
    take_refresh = idle_slot && refresh_turn;
    if (take_scan) begin
      s0_d = {1'b1, scan_init ? OpInit : OpClear, scan_idx, {PayloadW{1'b0}}};
    end else if (take_free) begin
      s0_d = {
        1'b1,
        OpFree,
        free_head[RSF_SEQ_W+RSF_EPOCH_W+:RSF_WIN_W],
        {(PayloadW - RSF_EPOCH_W - RSF_SEQ_W) {1'b0}},
        free_head[RSF_SEQ_W+RSF_EPOCH_W-1:0]
      };
    end else if (take_retry) begin
      s0_d = {1'b1, OpRetry, retry_idx, {PayloadW{1'b0}}};
    end else if (take_unsync) begin
      s0_d = {1'b1, OpUnsync, unsync_idx, {(PayloadW - 1) {1'b0}}, unsync_forget};
    end else if (take_lane) begin
      s0_d = {1'b1, OpLane, lane_peer, {RSF_CLASS_W{1'b0}}, lane_bits};
    end else if (take_reclaim) begin
      s0_d = {
        1'b1, OpScan, reclaim_q[RSF_WIN_W-1:0], {(PayloadW - 2) {1'b0}}, reclaim_q[RSF_WIN_W], 1'b1
      };
    end else if (take_visit) begin
      s0_d = {1'b1, OpVisit, pick_win, {(PayloadW - 1) {1'b0}}, pick_cont};
    end else if (take_refresh) begin
      s0_d = {1'b1, OpScan, refresh_idx, {PayloadW{1'b0}}};
    end else begin
      s0_d = {ReqStageW{1'b0}};
    end
  end

  assign pick_take = take_visit;

  // Retry marks. A control cell can park the syncs of up to four windows
  // of its peer at once.
  always @* begin : p_needvisit
    integer k;
    needvisit_d = needvisit_q;
    if (take_retry) begin
      needvisit_d[retry_idx] = 1'b0;
    end
    for (k = 0; k < RSF_NUM_CLASSES; k = k + 1) begin
      if (retry_mark[k]) begin
        needvisit_d[{retry_mark_peer, k[RSF_CLASS_W-1:0]}] = 1'b1;
      end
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
      .d({needvisit_d, !clear && (take_retry || (retry_flight_q && !retry_seen))}),
      .q({needvisit_q, retry_flight_q}),
      .err(reg_err[5])
  );


  assign parity_err = |reg_err;

endmodule
