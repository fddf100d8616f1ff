// Write-back side of the source pipeline. From each peer word written in s3
// we derive, for all four of its flows, the eligible hint of the VOQ, whether
// its charged packet may still be followed by one charged behind it, the
// request lane that the message block sends, and a trigger when a head packet
// has just become stuck.
module rsf_crd_src_out (
    clk,
    rst_n,
    lat,
    tv_req,
    run,
    csr_class_mode,
    ing_voq_nonempty,
    voq_removed,
    fresh_q,
    s2_trigger,
    s2_peer,
    s3_valid,
    s3_peer,
    s3_word,
    crd_voq_elig,
    crd_voq_more,
    tx_rd_en,
    tx_rd_addr,
    tx_rd_data,
    trigger_valid,
    trigger_peer,
    ecc_q,
    parity_err,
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
  localparam integer FlowW = 55;
  localparam integer WordW = RSF_NUM_CLASSES * FlowW;

  // Request lane: {credit, sync, epoch, backlog, next, end}
  localparam integer ReqW = 2 + RSF_EPOCH_W + 3 * RSF_SEQ_W;

  input wire clk;
  input wire rst_n;
  input wire lat;
  input wire tv_req;
  input wire run;
  input wire [RSF_NUM_CLASSES*RSF_MODE_W-1:0] csr_class_mode;
  input wire [RSF_NUM_VOQ-1:0] ing_voq_nonempty;
  input wire [RSF_NUM_VOQ-1:0] voq_removed;
  input wire [RSF_NUM_VOQ-1:0] fresh_q;
  input wire s2_trigger;
  input wire [RSF_EP_W-1:0] s2_peer;
  input wire s3_valid;
  input wire [RSF_EP_W-1:0] s3_peer;
  input wire [WordW-1:0] s3_word;
  output wire [RSF_NUM_VOQ-1:0] crd_voq_elig;
  output wire [RSF_NUM_VOQ-1:0] crd_voq_more;
  input wire tx_rd_en;
  input wire [RSF_VOQ_W-1:0] tx_rd_addr;
  output wire [ReqW-1:0] tx_rd_data;
  output wire trigger_valid;
  output wire [RSF_EP_W-1:0] trigger_peer;
  output wire [1:0] ecc_q;
  output wire parity_err;
  output wire tvec_err;

  // per flow of the written word
  wire [     RSF_NUM_CLASSES-1:0] flow_ready;
  wire [     RSF_NUM_CLASSES-1:0] flow_more;
  wire [     RSF_NUM_CLASSES-1:0] flow_stall;
  wire [     RSF_NUM_CLASSES-1:0] flow_stuck;
  wire [     RSF_NUM_CLASSES-1:0] flow_lost;
  wire [RSF_NUM_CLASSES*ReqW-1:0] flow_rd_lane;
  wire [   RSF_NUM_CLASSES*2-1:0] flow_ecc;
  wire [     RSF_NUM_CLASSES-1:0] flow_lanes_err;
  wire [     RSF_NUM_CLASSES-1:0] flow_tvec_err;

  wire [         RSF_NUM_VOQ-1:0] elig_q;
  wire [         RSF_NUM_VOQ-1:0] elig_d;
  wire [         RSF_NUM_VOQ-1:0] more_q;
  wire [         RSF_NUM_VOQ-1:0] more_d;
  wire [         RSF_NUM_VOQ-1:0] stuck_q;
  wire [         RSF_NUM_VOQ-1:0] stuck_d;
  wire [              RSF_EP_W:0] trigger_q;
  wire [              RSF_EP_W:0] trigger_d;
  wire [         RSF_CLASS_W-1:0] rd_class_q;
  reg  [                     1:0] lane_ecc;
  wire                            parity_elig_err;
  wire                            parity_stuck_err;
  wire                            parity_trigger_err;
  wire                            parity_class_err;

  genvar k;
  genvar v;

  generate
    for (k = 0; k < RSF_NUM_CLASSES; k = k + 1) begin : g_flow
      localparam [RSF_CLASS_W-1:0] Class = k;

      wire [    RSF_SEQ_W-1:0] limit;
      wire [    RSF_SEQ_W-1:0] next;
      wire [  RSF_EPOCH_W-1:0] epoch;
      wire                     synced;
      wire [RSF_VOQ_CNT_W-1:0] backlog;
      wire [   RSF_SIZE_W-1:0] head_len;
      wire                     head_sched;
      wire                     busy;
      wire [   RSF_SIZE_W-1:0] next_len;
      wire                     ahead;
      wire [    RSF_SEQ_W-1:0] diff;
      wire                     behind;
      wire                     covers;
      wire [   RSF_SIZE_W-1:0] charge_len;
      wire                     chargeable;
      wire                     next_short;
      wire                     fresh;
      wire [   RSF_MODE_W-1:0] mode;
      wire                     serve;
      wire [         ReqW-1:0] lane;

      // Comparator outputs we do not need at this site
      /* verilator lint_off UNUSEDSIGNAL */
      wire                     unused_equal;
      wire                     unused_tv_done;
      /* verilator lint_on UNUSEDSIGNAL */

      assign limit = s3_word[k*FlowW+LimitLo+:RSF_SEQ_W];
      assign next = s3_word[k*FlowW+NextLo+:RSF_SEQ_W];
      assign epoch = s3_word[k*FlowW+EpochLo+:RSF_EPOCH_W];
      assign synced = s3_word[k*FlowW+SyncedBit];
      assign backlog = s3_word[k*FlowW+BacklogLo+:RSF_VOQ_CNT_W];
      assign head_len = s3_word[k*FlowW+HeadLenLo+:RSF_SIZE_W];
      assign head_sched = s3_word[k*FlowW+HeadSchedBit];
      assign busy = s3_word[k*FlowW+BusyBit];
      assign next_len = s3_word[k*FlowW+NextLenLo+:RSF_SIZE_W];
      assign ahead = s3_word[k*FlowW+AheadBit];

      // eligibility hint and request lane of the written flow
      rsf_seqcmp_chk u_elig_cmp (
          .clk       (clk),
          .rst_n     (rst_n),
          .lat       (lat),
          .use_valid (s3_valid),
          .a         (limit),
          .b         (next),
          .diff      (diff),
          .a_behind_b(behind),
          .equal     (unused_equal),
          .tv_req    (tv_req),
          .err       (flow_tvec_err[k]),
          .tv_done   (unused_tv_done)
      );

      assign charge_len = busy ? next_len : head_len;
      assign covers = !behind && (diff >= {{(RSF_SEQ_W - RSF_SIZE_W) {1'b0}}, charge_len});
      assign fresh = fresh_q[{s3_peer, Class}];
      assign chargeable = busy ? (!ahead && (next_len != {RSF_SIZE_W{1'b0}})) :
                          (fresh && !head_sched && (head_len != {RSF_SIZE_W{1'b0}}));
      assign next_short = busy && !ahead && (next_len != {RSF_SIZE_W{1'b0}}) && !covers;
      assign mode = csr_class_mode[k*RSF_MODE_W+:RSF_MODE_W];
      assign serve = (mode == RSF_MODE_GC) || (mode == RSF_MODE_BE) || busy ||
                     ((head_len != {RSF_SIZE_W{1'b0}}) && !head_sched);
      assign flow_ready[k] = run && serve && synced && chargeable && covers;
      assign flow_stall[k] = s3_valid && run && serve && synced && fresh &&
                             (head_len != {RSF_SIZE_W{1'b0}}) && !covers;

      // Until the packet's first pop the backlog still counts the packet
      // itself, so the flag can be set with nothing behind it for a while.
      // A packet behind that is known to lack credit clears it.
      assign flow_more[k] = run && busy && (backlog != {RSF_VOQ_CNT_W{1'b0}}) && !next_short;

      // Only a head packet that has just become stuck asks for a control
      // cell. The refresh op passes every flow through here all the time, so
      // a stall that is still there must not trigger again. A trigger that
      // loses the register to one from stage 2 for another peer is left
      // unmarked and retried.
      assign flow_stuck[k] = flow_stall[k] && !stuck_q[{s3_peer, Class}];
      assign flow_lost[k] = flow_stuck[k] && s2_trigger && (s2_peer != s3_peer);

      // An unsynced flow asks for nothing until its packet in progress is
      // out. The packet end passes next_seq only by a fresh head packet that
      // is queued, so with no backlog it is next_seq.
      assign lane = {
        serve && (synced || !busy),
        !synced,
        epoch,
        backlog,
        next,
        next + ((fresh && (backlog != {RSF_VOQ_CNT_W{1'b0}})) ?
                {{(RSF_SEQ_W - RSF_SIZE_W) {1'b0}}, head_len} : {RSF_SEQ_W{1'b0}})
      };

      rsf_crd_lanes #(
          .IDX_W (RSF_EP_W),
          .LANE_W(ReqW)
      ) u_lanes (
          .clk       (clk),
          .rst_n     (rst_n),
          .lat       (lat),
          .wr_en     (s3_valid),
          .wr_idx    (s3_peer),
          .wr_lane   (lane),
          .rd_en     (tx_rd_en && (tx_rd_addr[RSF_CLASS_W-1:0] == Class)),
          .rd_idx    (tx_rd_addr[RSF_VOQ_W-1:RSF_CLASS_W]),
          .rd_lane   (flow_rd_lane[k*ReqW+:ReqW]),
          .ecc_q     (flow_ecc[k*2+:2]),
          .parity_err(flow_lanes_err[k])
      );
    end
  endgenerate

  // hint and stuck flags per VOQ
  generate
    for (v = 0; v < RSF_NUM_VOQ; v = v + 1) begin : g_voq
      localparam integer Dest = v / RSF_NUM_CLASSES;
      localparam [RSF_EP_W-1:0] Peer = Dest[RSF_EP_W-1:0];
      localparam integer Class = v % RSF_NUM_CLASSES;
      wire written;

      assign written = s3_valid && (s3_peer == Peer);
      assign elig_d[v] = written ?
          (flow_ready[Class] && ing_voq_nonempty[v] && !voq_removed[v]) :
          (elig_q[v] && run && ing_voq_nonempty[v] && !voq_removed[v]);
      assign more_d[v] = written ? flow_more[Class] : (more_q[v] && run);
      assign stuck_d[v] = written ? (flow_stall[Class] && !flow_lost[Class]) : stuck_q[v];
    end
  endgenerate

  rsf_preg #(
      .WIDTH(RSF_NUM_VOQ)
  ) u_stuck (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (stuck_d),
      .q    (stuck_q),
      .err  (parity_stuck_err)
  );

  rsf_preg #(
      .WIDTH(2 * RSF_NUM_VOQ)
  ) u_elig (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({more_d, elig_d}),
      .q    ({more_q, elig_q}),
      .err  (parity_elig_err)
  );

  assign crd_voq_elig = elig_q;
  assign crd_voq_more = more_q;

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

  assign tx_rd_data = flow_rd_lane[rd_class_q*ReqW+:ReqW];

  // Only the table that was read checks its word, so the flags are ORed.
  always @* begin : p_ecc
    integer c;
    lane_ecc = 2'b00;
    for (c = 0; c < RSF_NUM_CLASSES; c = c + 1) begin
      lane_ecc = lane_ecc | flow_ecc[c*2+:2];
    end
  end

  assign ecc_q = lane_ecc;

  // message triggers, one peer per cycle, and all flows of a word share it
  assign trigger_d = {s2_trigger || (|flow_stuck), s2_trigger ? s2_peer : s3_peer};

  rsf_preg #(
      .WIDTH(RSF_EP_W + 1)
  ) u_trigger (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (trigger_d),
      .q    (trigger_q),
      .err  (parity_trigger_err)
  );

  assign trigger_valid = trigger_q[RSF_EP_W];
  assign trigger_peer = trigger_q[RSF_EP_W-1:0];

  assign parity_err = parity_elig_err | parity_stuck_err | parity_trigger_err |
                      parity_class_err | (|flow_lanes_err);
  assign tvec_err = |flow_tvec_err;

endmodule
