// Write-back side of the source pipeline. From each flow word written in s3
// we derive the eligible hint of its VOQ, whether its charged packet may still
// be followed by one charged behind it, the request lane that the message
// block sends, and a trigger when the head packet has just become stuck.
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
    s3_idx,
    s3_limit,
    s3_next,
    s3_epoch,
    s3_synced,
    s3_backlog,
    s3_head_len,
    s3_head_sched,
    s3_busy,
    s3_next_len,
    s3_ahead,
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
  input wire [RSF_VOQ_W-1:0] s3_idx;
  input wire [RSF_SEQ_W-1:0] s3_limit;
  input wire [RSF_SEQ_W-1:0] s3_next;
  input wire [RSF_EPOCH_W-1:0] s3_epoch;
  input wire s3_synced;
  input wire [RSF_VOQ_CNT_W-1:0] s3_backlog;
  input wire [RSF_SIZE_W-1:0] s3_head_len;
  input wire s3_head_sched;
  input wire s3_busy;
  input wire [RSF_SIZE_W-1:0] s3_next_len;
  input wire s3_ahead;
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

  wire [  RSF_SEQ_W-1:0] s3_diff;
  wire                   s3_behind;
  wire                   s3_covers;
  wire [ RSF_SIZE_W-1:0] s3_charge_len;
  wire                   s3_chargeable;
  wire                   s3_next_short;
  wire                   s3_fresh;
  wire                   s3_credit;
  wire                   s3_serve;
  wire [       ReqW-1:0] s3_lane;
  wire [RSF_NUM_VOQ-1:0] elig_q;
  wire [RSF_NUM_VOQ-1:0] elig_d;
  wire [RSF_NUM_VOQ-1:0] more_q;
  wire [RSF_NUM_VOQ-1:0] more_d;
  wire                   s3_stall;
  wire                   s3_stuck;
  wire                   s3_stuck_lost;
  wire [RSF_NUM_VOQ-1:0] stuck_q;
  wire [RSF_NUM_VOQ-1:0] stuck_d;
  wire [     RSF_EP_W:0] trigger_q;
  wire [     RSF_EP_W:0] trigger_d;
  wire                   parity_elig_err;
  wire                   parity_stuck_err;
  wire                   parity_trigger_err;
  wire                   parity_lanes_err;

  // Comparator outputs we do not need at this site
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   unused_elig_equal;
  wire                   unused_tv_done;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar v;

  // eligibility hint and request lane of the written word
  rsf_seqcmp_chk u_elig_cmp (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (lat),
      .use_valid (s3_valid),
      .a         (s3_limit),
      .b         (s3_next),
      .diff      (s3_diff),
      .a_behind_b(s3_behind),
      .equal     (unused_elig_equal),
      .tv_req    (tv_req),
      .err       (tvec_err),
      .tv_done   (unused_tv_done)
  );

  assign s3_charge_len = s3_busy ? s3_next_len : s3_head_len;
  assign s3_covers = !s3_behind && (s3_diff >= {{(RSF_SEQ_W - RSF_SIZE_W) {1'b0}}, s3_charge_len});
  assign s3_fresh = fresh_q[s3_idx];
  assign s3_chargeable = s3_busy ? (!s3_ahead && (s3_next_len != {RSF_SIZE_W{1'b0}})) :
                         (s3_fresh && !s3_head_sched && (s3_head_len != {RSF_SIZE_W{1'b0}}));
  assign s3_next_short = s3_busy && !s3_ahead && (s3_next_len != {RSF_SIZE_W{1'b0}}) && !s3_covers;
  assign s3_credit =
      (csr_class_mode[s3_idx[RSF_CLASS_W-1:0]*RSF_MODE_W+:RSF_MODE_W] == RSF_MODE_GC) ||
      (csr_class_mode[s3_idx[RSF_CLASS_W-1:0]*RSF_MODE_W+:RSF_MODE_W] == RSF_MODE_BE);
  assign s3_serve = s3_credit || s3_busy || ((s3_head_len != {RSF_SIZE_W{1'b0}}) && !s3_head_sched);
  assign s3_stall = s3_valid && run && s3_serve && s3_synced && s3_fresh &&
                    (s3_head_len != {RSF_SIZE_W{1'b0}}) && !s3_covers;

  // Only a head packet that has just become stuck asks for a control cell. The
  // refresh op passes every VOQ through here all the time, so a stall that is
  // still there must not trigger again. A trigger that loses the register to
  // one from stage 2 for another peer is left unmarked and retried.
  assign s3_stuck = s3_stall && !stuck_q[s3_idx];
  assign s3_stuck_lost = s3_stuck && s2_trigger && (s2_peer != s3_idx[RSF_VOQ_W-1:RSF_CLASS_W]);

  generate
    for (v = 0; v < RSF_NUM_VOQ; v = v + 1) begin : g_stuck
      assign stuck_d[v] = (s3_valid && (s3_idx == v[RSF_VOQ_W-1:0])) ?
          (s3_stall && !s3_stuck_lost) : stuck_q[v];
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

  generate
    for (v = 0; v < RSF_NUM_VOQ; v = v + 1) begin : g_elig
      assign elig_d[v] = (s3_valid && (s3_idx == v[RSF_VOQ_W-1:0])) ?
          (run && s3_serve && s3_synced && s3_chargeable && s3_covers &&
           ing_voq_nonempty[v] && !voq_removed[v]) :
          (elig_q[v] && run && ing_voq_nonempty[v] && !voq_removed[v]);

      // Until the packet's first pop the backlog still counts the packet
      // itself, so the flag can be set with nothing behind it for a while.
      // A packet behind that is known to lack credit clears it.
      assign more_d[v] = (s3_valid && (s3_idx == v[RSF_VOQ_W-1:0])) ?
          (run && s3_busy && (s3_backlog != {RSF_VOQ_CNT_W{1'b0}}) && !s3_next_short) :
          (more_q[v] && run);
    end
  endgenerate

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

  // An unsynced flow asks for nothing until its packet in progress is out.
  // The packet end passes next_seq only by a fresh head packet that is
  // queued, so with no backlog it is next_seq.
  assign s3_lane = {
    s3_serve && (s3_synced || !s3_busy),
    !s3_synced,
    s3_epoch,
    s3_backlog,
    s3_next,
    s3_next + ((s3_fresh && (s3_backlog != {RSF_VOQ_CNT_W{1'b0}})) ?
               {{(RSF_SEQ_W - RSF_SIZE_W) {1'b0}}, s3_head_len} : {RSF_SEQ_W{1'b0}})
  };

  rsf_crd_lanes #(
      .IDX_W (RSF_VOQ_W),
      .LANE_W(ReqW)
  ) u_lanes (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (lat),
      .wr_en     (s3_valid),
      .wr_idx    (s3_idx),
      .wr_lane   (s3_lane),
      .rd_en     (tx_rd_en),
      .rd_idx    (tx_rd_addr),
      .rd_lane   (tx_rd_data),
      .ecc_q     (ecc_q),
      .parity_err(parity_lanes_err)
  );

  // message triggers, one peer per cycle
  assign trigger_d = {
    s2_trigger || s3_stuck, s2_trigger ? s2_peer : s3_idx[RSF_VOQ_W-1:RSF_CLASS_W]
  };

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

  assign parity_err = parity_elig_err | parity_stuck_err | parity_trigger_err | parity_lanes_err;

endmodule
