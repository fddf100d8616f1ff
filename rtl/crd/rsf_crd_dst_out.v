// What the destination pipeline sends from its written peer words: the
// window updates to rob, the grant lanes for the message block, pushes onto
// the active list and the resync events. A control cell can change all four
// windows of its peer in one write, so we queue the updates and the pushes
// and let them out one window per cycle. The arbiter holds back any request
// that could change what rob sees while the update queue has no room for it.
// The grant lane and the sync of a window leave together with its update,
// so neither a control cell nor rob sees a window ahead of rob's copy.
module rsf_crd_dst_out (
    clk,
    rst_n,
    lat,
    clear,
    inflight,
    upd_room,
    s2_peer,
    push_one,
    push_one_win,
    push_keep,
    push_visit,
    push_lanes,
    resync_mask,
    s3_write,
    s3_peer,
    s3_upd,
    s3_report,
    s3_fields,
    s3_init,
    sync_valid,
    sync_win,
    sync_seq,
    sync_epoch,
    push_valid,
    push_win,
    push_keep_q,
    push_visit_q,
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
    tx_rd_en,
    tx_rd_addr,
    tx_rd_data,
    ecc_q,
    parity_err
);

  // The shared include files hold constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Window update and grant lane of one class:
  // {lane epoch, resync, synced, next_seq, limit}
  localparam integer FieldW = RSF_EPOCH_W + 2 + 2 * RSF_SEQ_W;

  // Grant lane: {valid, resync, epoch, limit}
  localparam integer GntW = 2 + RSF_EPOCH_W + RSF_SEQ_W;

  // Update queue entry: {peer, sync, classes, classes reported to rob,
  // fields of the four classes}. A class whose lane changed alone is written
  // to its lane table without an update to rob.
  localparam integer EntryW = RSF_EP_W + 1 + 2 * RSF_NUM_CLASSES + RSF_NUM_CLASSES * FieldW;

  // sync held back behind the queue: {valid, window, seq, epoch}
  localparam integer SyncW = 1 + RSF_WIN_W + RSF_SEQ_W + RSF_EPOCH_W;
  localparam integer UpdDepth = 8;
  localparam integer CountW = 4;
  localparam [CountW:0] RoomLimit = UpdDepth[CountW:0];

  // Resync events still to be counted, saturating
  localparam integer ResyncW = 7;

  input wire clk;
  input wire rst_n;
  input wire lat;
  input wire clear;
  input wire [1:0] inflight;
  output wire upd_room;
  input wire [RSF_EP_W-1:0] s2_peer;
  input wire push_one;
  input wire [RSF_WIN_W-1:0] push_one_win;
  input wire push_keep;
  input wire push_visit;
  input wire [RSF_NUM_CLASSES-1:0] push_lanes;
  input wire [RSF_NUM_CLASSES-1:0] resync_mask;
  input wire s3_write;
  input wire [RSF_EP_W-1:0] s3_peer;
  input wire [RSF_NUM_CLASSES-1:0] s3_upd;
  input wire [RSF_NUM_CLASSES-1:0] s3_report;
  input wire [RSF_NUM_CLASSES*FieldW-1:0] s3_fields;
  input wire s3_init;
  input wire sync_valid;
  input wire [RSF_WIN_W-1:0] sync_win;
  input wire [RSF_SEQ_W-1:0] sync_seq;
  input wire [RSF_EPOCH_W-1:0] sync_epoch;
  output wire push_valid;
  output wire [RSF_WIN_W-1:0] push_win;
  output wire push_keep_q;
  output wire push_visit_q;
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
  input wire tx_rd_en;
  input wire [RSF_WIN_W-1:0] tx_rd_addr;
  output wire [GntW-1:0] tx_rd_data;
  output wire [1:0] ecc_q;
  output wire parity_err;

  wire [              EntryW-1:0] head;

  // Never full while the arbiter keeps room, which the FIFO checker watches
  /* verilator lint_off UNUSEDSIGNAL */
  wire                            queue_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                            queue_empty;
  wire [              CountW-1:0] queue_count;
  wire                            queue_push;
  wire                            queue_pop;
  wire [     RSF_NUM_CLASSES-1:0] head_mask;
  wire [     RSF_NUM_CLASSES-1:0] head_report;
  wire                            emit_valid;
  wire                            emit_report;
  wire [     RSF_NUM_CLASSES-1:0] head_left;
  reg  [         RSF_CLASS_W-1:0] head_pick;
  wire [     RSF_NUM_CLASSES-1:0] head_bit;
  wire [     RSF_NUM_CLASSES-1:0] sent_q;
  wire [     RSF_NUM_CLASSES-1:0] sent_d;
  wire                            bypass;
  reg  [         RSF_CLASS_W-1:0] bypass_pick;
  wire [     RSF_NUM_CLASSES-1:0] entry_mask;
  wire [              FieldW-1:0] upd_fields;
  wire [                GntW-1:0] upd_lane;
  wire                            head_sync;
  wire                            sync_here;
  wire                            sync_now;
  wire [               SyncW-1:0] sync_q;
  wire [               SyncW-1:0] sync_d;

  wire [         RSF_NUM_WIN-1:0] lane_push_q;
  reg  [         RSF_NUM_WIN-1:0] lane_push_d;
  wire [         RSF_NUM_WIN-1:0] lane_push_onehot;
  wire [           RSF_WIN_W-1:0] lane_push_idx;
  wire                            lane_push_any;
  wire                            lane_push_take;
  wire [           RSF_WIN_W+2:0] push_d;

  wire [             ResyncW-1:0] resync_q;
  reg  [             ResyncW-1:0] resync_d;
  reg  [                     2:0] resync_add;

  wire [RSF_NUM_CLASSES*GntW-1:0] class_rd_lane;
  wire [   RSF_NUM_CLASSES*2-1:0] class_ecc;
  wire [     RSF_NUM_CLASSES-1:0] class_lanes_err;
  wire [         RSF_CLASS_W-1:0] rd_class_q;
  wire                            parity_class_err;
  reg  [                     1:0] lane_ecc;
  wire [                     6:0] reg_err;

  // The queue takes what the bypass does not send at once. A request may
  // start only if every request already in the pipeline can still find an
  // entry.
  assign upd_room = ({1'b0, queue_count} + {{(CountW - 1) {1'b0}}, inflight} +
                     {{CountW{1'b0}}, s3_write && (|s3_upd)}) < RoomLimit;

  // The bypass takes the window of a sync, or else the lowest changed class
  // of the written word. The sync comes out of rsf_crd_space in the cycle
  // its word is written.
  always @* begin : p_bypass_pick
    integer k;
    bypass_pick = {RSF_CLASS_W{1'b0}};
    for (k = RSF_NUM_CLASSES - 1; k >= 0; k = k - 1) begin
      if (s3_upd[k]) begin
        bypass_pick = k[RSF_CLASS_W-1:0];
      end
    end
    if (sync_valid) begin
      bypass_pick = sync_win[RSF_CLASS_W-1:0];
    end
  end

  // With the queue empty the lowest changed window goes out straight from
  // the write-back flops, as rob expects in the common case.
  assign bypass = queue_empty && s3_write && (|s3_upd);
  assign entry_mask = bypass ? (s3_upd & ~(4'b0001 << bypass_pick)) : s3_upd;
  assign queue_push = s3_write && (|entry_mask);

  rsf_fifo #(
      .WIDTH(EntryW),
      .DEPTH(UpdDepth),
      .CNT_W(CountW)
  ) u_upd_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .push (queue_push),
      .wdata({s3_peer, sync_valid && !bypass, entry_mask, s3_report, s3_fields}),
      .pop  (queue_pop),
      .rdata(head),
      .full (queue_full),
      .empty(queue_empty),
      .count(queue_count),
      .err  (reg_err[0])
  );

  // head entry, one class per cycle, lowest first
  assign head_mask   = head[RSF_NUM_CLASSES*FieldW+RSF_NUM_CLASSES+:RSF_NUM_CLASSES];
  assign head_report = head[RSF_NUM_CLASSES*FieldW+:RSF_NUM_CLASSES];
  assign head_left   = head_mask & ~sent_q;

  always @* begin : p_head_pick
    integer k;
    head_pick = {RSF_CLASS_W{1'b0}};
    for (k = RSF_NUM_CLASSES - 1; k >= 0; k = k - 1) begin
      if (head_left[k]) begin
        head_pick = k[RSF_CLASS_W-1:0];
      end
    end
  end

  assign head_bit = 4'b0001 << head_pick;
  assign queue_pop = !queue_empty && ((head_left & ~head_bit) == {RSF_NUM_CLASSES{1'b0}});
  assign sent_d = (queue_empty || queue_pop) ? {RSF_NUM_CLASSES{1'b0}} : (sent_q | head_bit);

  rsf_preg #(
      .WIDTH(RSF_NUM_CLASSES)
  ) u_sent (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (sent_d),
      .q    (sent_q),
      .err  (reg_err[1])
  );

  assign upd_fields = queue_empty ? s3_fields[bypass_pick*FieldW+:FieldW] :
      head[head_pick*FieldW+:FieldW];

  assign emit_valid = !queue_empty || bypass;
  assign emit_report = queue_empty ? s3_report[bypass_pick] : head_report[head_pick];
  assign crd_win_upd_valid = emit_valid && emit_report;
  assign crd_win_upd_win = queue_empty ? {s3_peer, bypass_pick} :
      {head[EntryW-1-:RSF_EP_W], head_pick};
  assign crd_win_upd_synced = upd_fields[2*RSF_SEQ_W];

  // A sync whose window did not go out by the bypass waits for the entry
  // that carries its update. Only one sync is open at a time.
  assign head_sync = head[RSF_NUM_CLASSES*FieldW+2*RSF_NUM_CLASSES];
  assign sync_here = !queue_empty && head_sync && sync_q[SyncW-1] &&
      (head_pick == sync_q[RSF_SEQ_W+RSF_EPOCH_W+:RSF_CLASS_W]);
  assign sync_now = sync_valid && bypass;
  assign sync_d = (sync_valid && !bypass) ? {1'b1, sync_win, sync_seq, sync_epoch} :
      (sync_here ? {SyncW{1'b0}} : sync_q);

  rsf_preg #(
      .WIDTH(SyncW)
  ) u_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (sync_d),
      .q    (sync_q),
      .err  (reg_err[6])
  );

  assign crd_sync_valid = sync_now || sync_here;
  assign crd_sync_win = sync_now ? sync_win : sync_q[RSF_SEQ_W+RSF_EPOCH_W+:RSF_WIN_W];
  assign crd_sync_seq = sync_now ? sync_seq : sync_q[RSF_EPOCH_W+:RSF_SEQ_W];
  assign crd_sync_epoch = sync_now ? sync_epoch : sync_q[RSF_EPOCH_W-1:0];
  assign crd_win_upd_src_next = upd_fields[RSF_SEQ_W+:RSF_SEQ_W];
  assign crd_win_upd_limit = upd_fields[0+:RSF_SEQ_W];

  assign upd_lane = {
    upd_fields[2*RSF_SEQ_W] || upd_fields[2*RSF_SEQ_W+1],
    upd_fields[2*RSF_SEQ_W+1],
    upd_fields[2*RSF_SEQ_W+2+:RSF_EPOCH_W],
    upd_fields[0+:RSF_SEQ_W]
  };

  // Pushes of a control cell wait in a flag per window and go to the
  // scheduler in cycles that no other push uses.
  rsf_rr_arb #(
      .N    (RSF_NUM_WIN),
      .IDX_W(RSF_WIN_W)
  ) u_push_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .lat      (lat),
      .req      (lane_push_q),
      .advance  (lane_push_take),
      .grant    (lane_push_onehot),
      .grant_idx(lane_push_idx),
      .any      (lane_push_any),
      .err      (reg_err[2])
  );

  // A visit reports to the scheduler even when it pushes nothing, because
  // that ends the turn of its window.
  assign lane_push_take = lane_push_any && !push_one && !push_visit;

  always @* begin : p_lane_push
    integer k;
    lane_push_d = lane_push_q & ~(lane_push_take ? lane_push_onehot : {RSF_NUM_WIN{1'b0}});
    for (k = 0; k < RSF_NUM_CLASSES; k = k + 1) begin
      if (push_lanes[k]) begin
        lane_push_d[{s2_peer, k[RSF_CLASS_W-1:0]}] = 1'b1;
      end
    end
    if (clear) begin
      lane_push_d = {RSF_NUM_WIN{1'b0}};
    end
  end

  rsf_preg #(
      .WIDTH(RSF_NUM_WIN)
  ) u_lane_push (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (lane_push_d),
      .q    (lane_push_q),
      .err  (reg_err[3])
  );

  // The push leaves a flop because it is decided late in s2 and the list
  // write behind it is long. The window stays off the list for one more
  // cycle, which only delays its next visit.
  // {push, keep the turn, visit, window}
  assign push_d = (push_one || push_visit) ? {push_one, push_keep, push_visit, push_one_win} :
      {lane_push_take, 2'b00, lane_push_idx};

  rsf_preg #(
      .WIDTH(RSF_WIN_W + 3)
  ) u_push (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (push_d),
      .q    ({push_valid, push_keep_q, push_visit_q, push_win}),
      .err  (reg_err[4])
  );

  // resync events, one per cycle
  always @* begin : p_resync
    integer k;
    resync_add = 3'd0;
    for (k = 0; k < RSF_NUM_CLASSES; k = k + 1) begin
      resync_add = resync_add + {2'b00, resync_mask[k]};
    end
    resync_d = resync_q - {{(ResyncW - 1) {1'b0}}, (resync_q != {ResyncW{1'b0}})};
    if (resync_d > {ResyncW{1'b1}} - {{(ResyncW - 3) {1'b0}}, resync_add}) begin
      resync_d = {ResyncW{1'b1}};
    end else begin
      resync_d = resync_d + {{(ResyncW - 3) {1'b0}}, resync_add};
    end
  end

  rsf_preg #(
      .WIDTH(ResyncW)
  ) u_resync (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (resync_d),
      .q    (resync_q),
      .err  (reg_err[5])
  );

  assign resync_evt = (resync_q != {ResyncW{1'b0}});

  // Grant lanes, one table per class. A lane is written as its window
  // update leaves, and the scan after reset writes zero lanes straight away.
  genvar k;
  generate
    for (k = 0; k < RSF_NUM_CLASSES; k = k + 1) begin : g_lanes
      localparam [RSF_CLASS_W-1:0] Class = k;

      rsf_crd_lanes #(
          .IDX_W (RSF_EP_W),
          .LANE_W(GntW)
      ) u_lanes (
          .clk       (clk),
          .rst_n     (rst_n),
          .lat       (lat),
          .wr_en     (s3_init || (emit_valid && (crd_win_upd_win[RSF_CLASS_W-1:0] == Class))),
          .wr_idx    (s3_init ? s3_peer : crd_win_upd_win[RSF_WIN_W-1:RSF_CLASS_W]),
          .wr_lane   (s3_init ? {GntW{1'b0}} : upd_lane),
          .rd_en     (tx_rd_en && (tx_rd_addr[RSF_CLASS_W-1:0] == Class)),
          .rd_idx    (tx_rd_addr[RSF_WIN_W-1:RSF_CLASS_W]),
          .rd_lane   (class_rd_lane[k*GntW+:GntW]),
          .ecc_q     (class_ecc[k*2+:2]),
          .parity_err(class_lanes_err[k])
      );
    end
  endgenerate

  // The lane tables answer in the cycle after the read, so the class that
  // picks the answer is kept for one cycle.
  rsf_preg #(
      .WIDTH(RSF_CLASS_W)
  ) u_rd_class (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (tx_rd_en),
      .d    (tx_rd_addr[RSF_CLASS_W-1:0]),
      .q    (rd_class_q),
      .err  (parity_class_err)
  );

  assign tx_rd_data = class_rd_lane[rd_class_q*GntW+:GntW];

  // Only the table that was read checks its word, so the flags are ORed.
  always @* begin : p_ecc
    integer c;
    lane_ecc = 2'b00;
    for (c = 0; c < RSF_NUM_CLASSES; c = c + 1) begin
      lane_ecc = lane_ecc | class_ecc[c*2+:2];
    end
  end

  assign ecc_q = lane_ecc;
  assign parity_err = (|reg_err) | parity_class_err | (|class_lanes_err);

endmodule
