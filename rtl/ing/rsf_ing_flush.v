// Flush walk of the ingress queues. A queue of a removed destination is
// flushed whole, a queue of a lost peer only while its head is a credit
// packet, and a head that is busy or waits for its go is never stepped. A
// flushing head is stepped to its EOP whatever the destination's state is
// now, so the walk takes whole packets. A round-robin arbiter picks the next
// queue, and the pick is registered and checked again against the current
// flags in the cycle of the step.
module rsf_ing_flush (
    clk,
    rst_n,
    lat,
    flush_allow,
    app_pending,
    csr_ep_count,
    peer_lost,
    go_valid,
    go_voq,
    go_done,
    go_ok,
    voq_nonempty,
    voq_sched,
    busy,
    flushing,
    upd_valid,
    upd_voq,
    upd_flush_sop,
    sop_wait,
    go_granted,
    go_grant_voq,
    flush_go,
    flush_voq,
    err
);

  `include "rsf_params.vh"

  localparam integer GoValid = 0;
  localparam integer GoVoqLo = 1;
  localparam integer GoW = GoVoqLo + RSF_VOQ_W;

  input wire clk;
  input wire rst_n;
  input wire lat;

  input wire flush_allow;
  input wire app_pending;
  input wire [RSF_EPCNT_W-1:0] csr_ep_count;
  input wire [RSF_NUM_EP-1:0] peer_lost;
  input wire go_valid;
  input wire [RSF_VOQ_W-1:0] go_voq;
  input wire go_done;
  input wire go_ok;
  input wire [RSF_NUM_VOQ-1:0] voq_nonempty;
  input wire [RSF_NUM_VOQ-1:0] voq_sched;
  input wire [RSF_NUM_VOQ-1:0] busy;
  input wire [RSF_NUM_VOQ-1:0] flushing;
  input wire upd_valid;
  input wire [RSF_VOQ_W-1:0] upd_voq;
  input wire upd_flush_sop;
  input wire [RSF_NUM_VOQ-1:0] sop_wait;

  output wire go_granted;
  output wire [RSF_VOQ_W-1:0] go_grant_voq;
  output wire flush_go;
  output wire [RSF_VOQ_W-1:0] flush_voq;
  output wire err;

  // Packet go, one request outstanding
  wire [GoW-1:0] go_q;
  reg [GoW-1:0] go_d;
  wire go_perr;

  always @* begin
    go_d = go_q;
    if (go_valid) begin
      go_d[GoValid] = 1'b1;
      go_d[GoVoqLo+:RSF_VOQ_W] = go_voq;
    end else if (go_done) begin
      go_d[GoValid] = 1'b0;
    end
  end

  rsf_preg #(
      .WIDTH(GoW)
  ) u_go (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (go_d),
      .q    (go_q),
      .err  (go_perr)
  );

  assign go_granted   = go_done & go_ok & go_q[GoValid];
  assign go_grant_voq = go_q[GoVoqLo+:RSF_VOQ_W];

  // Destination state, registered to keep the port inputs off the step
  // decision. A change reaches the requests one cycle late.
  wire [RSF_NUM_EP-1:0] removed_q;
  wire [RSF_NUM_EP-1:0] lost_q;
  wire [RSF_NUM_EP-1:0] removed_d;
  wire dest_perr;

  genvar d;
  generate
    for (d = 0; d < RSF_NUM_EP; d = d + 1) begin : g_dest
      localparam [RSF_EPCNT_W-1:0] DestIndex = d[RSF_EPCNT_W-1:0];

      assign removed_d[d] = DestIndex >= csr_ep_count;
    end
  endgenerate

  rsf_preg #(
      .WIDTH(2 * RSF_NUM_EP)
  ) u_dest (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({peer_lost, removed_d}),
      .q    ({lost_q, removed_q}),
      .err  (dest_perr)
  );

  // Requests. rsf_crd can still charge a head from its old word until it has
  // computed the update of the head's first flush step, and it refuses every
  // go of the queue until then (sop_wait). We step that queue no further in
  // the meantime, so one such update per queue is on its way at most.
  wire [RSF_NUM_VOQ-1:0] flush_req;

  genvar v;
  generate
    for (v = 0; v < RSF_NUM_VOQ; v = v + 1) begin : g_flush
      localparam integer Dest = v / RSF_NUM_CLASSES;
      wire pending;
      wire sop_on_way;

      assign pending = go_q[GoValid] & (go_q[GoVoqLo+:RSF_VOQ_W] == v);
      assign sop_on_way = sop_wait[v] | (upd_valid & upd_flush_sop & (upd_voq == v));
      assign flush_req[v] = voq_nonempty[v] & !busy[v] & !pending & !sop_on_way
          & (flushing[v] | removed_q[Dest] | (lost_q[Dest] & !voq_sched[v]));
    end
  endgenerate

  wire flush_any;
  wire [RSF_VOQ_W-1:0] arb_voq;
  wire arb_perr;

  /* verilator lint_off PINCONNECTEMPTY */
  rsf_rr_arb #(
      .N    (RSF_NUM_VOQ),
      .IDX_W(RSF_VOQ_W)
  ) u_flush_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .lat      (lat),
      .req      (flush_req),
      .advance  (flush_go),
      .grant    (),
      .grant_idx(arb_voq),
      .any      (flush_any),
      .err      (arb_perr)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Registered pick. A go asked for in this very cycle holds it too. Steps
  // are two cycles apart so that each sees the flags of the last.
  wire [RSF_VOQ_W:0] cand_q;
  wire cand_perr;
  wire cool_q;
  wire cool_perr;

  rsf_preg #(
      .WIDTH(RSF_VOQ_W + 1)
  ) u_cand (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({arb_voq, flush_any}),
      .q    (cand_q),
      .err  (cand_perr)
  );

  assign flush_voq = cand_q[RSF_VOQ_W:1];
  assign flush_go = flush_allow & !app_pending & cand_q[0] & flush_req[flush_voq] & !cool_q
      & !(go_valid & (go_voq == flush_voq));

  rsf_preg #(
      .WIDTH(1)
  ) u_cool (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (flush_go),
      .q    (cool_q),
      .err  (cool_perr)
  );

  assign err = go_perr | dest_perr | arb_perr | cand_perr | cool_perr;

endmodule
