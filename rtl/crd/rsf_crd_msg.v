// Control cells in both directions.
// Received cells pass the per-peer control sequence check and are registered
// as four request lanes and four grant lanes for one peer. Outgoing cells
// are queued as one pending bit per peer and picked round robin, at least 32
// cycles apart per peer. While a cell is offered to spr we rebuild its payload
// every cycle from the live state, so spr always takes the newest fields,
// and we report back exactly the limits and resync flags it carried.
module rsf_crd_msg (
    clk,
    rst_n,
    lat,
    tv_req,
    run,
    quiet,
    clear,
    sm_kill,
    csr_ep_id,
    csr_ep_count,
    csr_peer_en,
    csr_refresh,
    csr_quiet,
    spr_plane_active,
    spr_ctl_rx_valid,
    spr_ctl_rx_src,
    spr_ctl_rx_seq,
    spr_ctl_rx_payload,
    spr_ctl_ready,
    ing_voq_cells,
    src_next_seq,
    src_req_valid,
    src_req_sync,
    src_req_epoch,
    src_req_end,
    src_trigger,
    win_limit,
    win_synced,
    win_epoch,
    win_resync,
    dst_trigger,
    sch_trigger,
    crd_ctl_valid,
    crd_ctl_peer,
    crd_ctl_plane_mask,
    crd_ctl_payload,
    rx_valid,
    rx_peer,
    rx_req_valid,
    rx_req_sync,
    rx_req_epoch,
    rx_req_backlog,
    rx_req_next,
    rx_req_end,
    rx_gnt_valid,
    rx_gnt_resync,
    rx_gnt_epoch,
    rx_gnt_limit,
    restart_valid,
    restart_peer,
    sent_valid,
    sent_peer,
    sent_limit,
    sent_resync,
    stale_evt,
    msg_parity_err,
    msg_tvec_err
);

  // The shared include files hold constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  `include "rsf_cell.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire lat;
  input wire tv_req;
  input wire run;
  input wire quiet;
  input wire clear;
  input wire sm_kill;
  input wire [RSF_EP_W-1:0] csr_ep_id;
  input wire [RSF_EPCNT_W-1:0] csr_ep_count;
  input wire [RSF_NUM_EP-1:0] csr_peer_en;
  input wire [RSF_TMO_W-1:0] csr_refresh;
  input wire [RSF_TMO_W-1:0] csr_quiet;
  input wire [RSF_NUM_PLANES-1:0] spr_plane_active;
  input wire spr_ctl_rx_valid;
  input wire [RSF_EP_W-1:0] spr_ctl_rx_src;
  input wire [RSF_SEQ_W-1:0] spr_ctl_rx_seq;
  input wire [RSF_CTL_BODY_W-1:0] spr_ctl_rx_payload;
  input wire spr_ctl_ready;
  input wire [RSF_NUM_VOQ*RSF_VOQ_CNT_W-1:0] ing_voq_cells;
  input wire [RSF_NUM_VOQ*RSF_SEQ_W-1:0] src_next_seq;
  input wire [RSF_NUM_VOQ-1:0] src_req_valid;
  input wire [RSF_NUM_VOQ-1:0] src_req_sync;
  input wire [RSF_NUM_VOQ*RSF_EPOCH_W-1:0] src_req_epoch;
  input wire [RSF_NUM_VOQ*RSF_SEQ_W-1:0] src_req_end;
  input wire [RSF_NUM_VOQ-1:0] src_trigger;
  input wire [RSF_NUM_WIN*RSF_SEQ_W-1:0] win_limit;
  input wire [RSF_NUM_WIN-1:0] win_synced;
  input wire [RSF_NUM_WIN*RSF_EPOCH_W-1:0] win_epoch;
  input wire [RSF_NUM_WIN-1:0] win_resync;
  input wire [RSF_NUM_EP-1:0] dst_trigger;
  input wire [RSF_NUM_EP-1:0] sch_trigger;
  output wire crd_ctl_valid;
  output wire [RSF_EP_W-1:0] crd_ctl_peer;
  output wire [RSF_NUM_PLANES-1:0] crd_ctl_plane_mask;
  output wire [RSF_CTL_BODY_W-1:0] crd_ctl_payload;
  output wire rx_valid;
  output wire [RSF_EP_W-1:0] rx_peer;
  output wire [RSF_NUM_CLASSES-1:0] rx_req_valid;
  output wire [RSF_NUM_CLASSES-1:0] rx_req_sync;
  output wire [RSF_NUM_CLASSES*RSF_EPOCH_W-1:0] rx_req_epoch;
  output wire [RSF_NUM_CLASSES*RSF_SEQ_W-1:0] rx_req_backlog;
  output wire [RSF_NUM_CLASSES*RSF_SEQ_W-1:0] rx_req_next;
  output wire [RSF_NUM_CLASSES*RSF_SEQ_W-1:0] rx_req_end;
  output wire [RSF_NUM_CLASSES-1:0] rx_gnt_valid;
  output wire [RSF_NUM_CLASSES-1:0] rx_gnt_resync;
  output wire [RSF_NUM_CLASSES*RSF_EPOCH_W-1:0] rx_gnt_epoch;
  output wire [RSF_NUM_CLASSES*RSF_SEQ_W-1:0] rx_gnt_limit;
  output wire restart_valid;
  output wire [RSF_EP_W-1:0] restart_peer;
  output wire sent_valid;
  output wire [RSF_EP_W-1:0] sent_peer;
  output wire [RSF_NUM_CLASSES*RSF_SEQ_W-1:0] sent_limit;
  output wire [RSF_NUM_CLASSES-1:0] sent_resync;
  output wire stale_evt;
  output wire msg_parity_err;
  output wire msg_tvec_err;

  localparam integer LaneBits = RSF_NUM_CLASSES * RSF_CTL_LANE_W;
  localparam integer BodyW = LaneBits + RSF_CTL_LANE_W;
  localparam [RSF_TMO_W-1:0] MinGap = 32;
  localparam [RSF_TMO_W-1:0] RefreshMargin = 64;
  localparam integer RoundW = 6;
  localparam integer AnnounceW = RoundW + RSF_PLANE_W;
  localparam [RSF_TMO_W-1:0] TimerMax = {RSF_TMO_W{1'b1}};
  localparam integer RxW = 2 + RSF_EP_W + LaneBits;

  // Receive
  wire                                rx_peer_ok;
  wire                                rx_restart_bit;
  wire [               RSF_SEQ_W-1:0] rx_newest;
  wire                                rx_known;
  wire                                rx_first_restart;
  wire                                rx_behind;
  wire                                rx_equal;
  wire                                rx_accept;
  wire                                rx_cmp_err;
  wire [    RSF_NUM_EP*RSF_SEQ_W-1:0] newest_q;
  reg  [    RSF_NUM_EP*RSF_SEQ_W-1:0] newest_d;
  wire [              RSF_NUM_EP-1:0] known_q;
  reg  [              RSF_NUM_EP-1:0] known_d;
  wire [    RSF_NUM_EP*RSF_TMO_W-1:0] holdoff_q;
  reg  [    RSF_NUM_EP*RSF_TMO_W-1:0] holdoff_d;
  wire                                rx_held;
  wire                                stale_d;
  wire [              RSF_NUM_EP-1:0] restarting_q;
  reg  [              RSF_NUM_EP-1:0] restarting_d;
  wire [                     RxW-1:0] rx_s1_q;
  wire [                     RxW-1:0] rx_s1_d;
  wire [                         4:0] rx_err;
  wire [                LaneBits-1:0] rx_lanes;

  // Transmit
  wire [              RSF_NUM_EP-1:0] peer_enabled;
  wire [              RSF_NUM_EP-1:0] pend_q;
  wire [              RSF_NUM_EP-1:0] pend_d;
  wire [              RSF_NUM_EP-1:0] trigger;
  wire [              RSF_NUM_EP-1:0] eligible;
  wire [    RSF_NUM_EP*RSF_TMO_W-1:0] timer_q;
  wire [    RSF_NUM_EP*RSF_TMO_W-1:0] timer_d;
  wire [               RSF_TMO_W-1:0] refresh_level;
  wire [               AnnounceW-1:0] announce_q;
  wire [               AnnounceW-1:0] announce_d;
  wire                                round_start;
  wire [             RSF_PLANE_W-1:0] round_plane;
  wire                                pick_any;
  wire [                RSF_EP_W-1:0] pick_idx;
  wire                                pick;
  wire                                taken;
  wire [1+1+RSF_EP_W+RSF_PLANE_W-1:0] offer_q;
  wire [1+1+RSF_EP_W+RSF_PLANE_W-1:0] offer_d;
  wire                                busy;
  wire                                loaded;
  wire [                RSF_EP_W-1:0] offer_peer;
  wire [             RSF_PLANE_W-1:0] offer_plane;
  reg  [                   BodyW-1:0] body_d;
  wire [                   BodyW-1:0] body_q;
  wire [                         5:0] tx_err;

  // Comparator outputs we do not need at this site
  /* verilator lint_off UNUSEDSIGNAL */
  wire [              RSF_NUM_EP-1:0] unused_peer_grant;
  wire [               RSF_SEQ_W-1:0] unused_stale_cmp_diff;
  wire                                unused_stale_cmp_tv_done;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar e;
  genvar c;

  // enabled peers
  generate
    for (e = 0; e < RSF_NUM_EP; e = e + 1) begin : g_peer
      assign peer_enabled[e] = ({1'b0, e[RSF_EP_W-1:0]} < csr_ep_count) && csr_peer_en[e] &&
                               (csr_ep_id != e[RSF_EP_W-1:0]);
    end
  endgenerate

  // control sequence check
  assign rx_peer_ok = !clear && peer_enabled[spr_ctl_rx_src];
  assign rx_restart_bit = spr_ctl_rx_payload[RSF_CTL_RESTART];
  assign rx_newest = newest_q[spr_ctl_rx_src*RSF_SEQ_W+:RSF_SEQ_W];
  assign rx_known = known_q[spr_ctl_rx_src];
  assign rx_first_restart = !restarting_q[spr_ctl_rx_src];

  rsf_seqcmp_chk u_stale_cmp (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (lat),
      .use_valid (spr_ctl_rx_valid),
      .a         (spr_ctl_rx_seq),
      .b         (rx_newest),
      .diff      (unused_stale_cmp_diff),
      .a_behind_b(rx_behind),
      .equal     (rx_equal),
      .tv_req    (tv_req),
      .err       (rx_cmp_err),
      .tv_done   (unused_stale_cmp_tv_done)
  );

  // Around a restart both lives can overlap by one plane latency. Old normal
  // cells can follow the first announcement and late announcements can follow
  // the first normal cell, so for half the quiet period after either change
  // we drop the other kind.
  assign rx_held = ({holdoff_q[spr_ctl_rx_src*RSF_TMO_W+:RSF_TMO_W], 1'b0} < {1'b0, csr_quiet}) &&
                   (restarting_q[spr_ctl_rx_src] != rx_restart_bit);

  // While we are quiet every normal cell is dropped without counting, since
  // it was sent to our previous life.
  assign rx_accept = spr_ctl_rx_valid && rx_peer_ok && !rx_held &&
                     (rx_restart_bit || (run && (!rx_known || (!rx_behind && !rx_equal))));
  assign stale_d = spr_ctl_rx_valid && rx_peer_ok && !rx_accept && (run || rx_restart_bit);

  always @* begin : p_track
    integer k;
    newest_d     = newest_q;
    known_d      = known_q;
    restarting_d = restarting_q;
    for (k = 0; k < RSF_NUM_EP; k = k + 1) begin
      holdoff_d[k*RSF_TMO_W+:RSF_TMO_W] = holdoff_q[k*RSF_TMO_W+:RSF_TMO_W];
      if (holdoff_q[k*RSF_TMO_W+:RSF_TMO_W] != TimerMax) begin
        holdoff_d[k*RSF_TMO_W+:RSF_TMO_W] = holdoff_q[k*RSF_TMO_W+:RSF_TMO_W] + 1'b1;
      end
    end
    if (rx_accept && (rx_restart_bit != restarting_q[spr_ctl_rx_src])) begin
      holdoff_d[spr_ctl_rx_src*RSF_TMO_W+:RSF_TMO_W] = {RSF_TMO_W{1'b0}};
    end
    if (rx_accept) begin
      known_d[spr_ctl_rx_src] = 1'b1;
      restarting_d[spr_ctl_rx_src] = rx_restart_bit;
      newest_d[spr_ctl_rx_src*RSF_SEQ_W+:RSF_SEQ_W] = spr_ctl_rx_seq;
    end
    if (clear) begin
      known_d      = {RSF_NUM_EP{1'b0}};
      restarting_d = {RSF_NUM_EP{1'b0}};
    end
  end

  rsf_preg #(
      .WIDTH(RSF_NUM_EP * RSF_SEQ_W)
  ) u_newest (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (newest_d),
      .q    (newest_q),
      .err  (rx_err[0])
  );

  rsf_preg #(
      .WIDTH      (RSF_NUM_EP * RSF_TMO_W),
      .RESET_VALUE({RSF_NUM_EP{TimerMax}})
  ) u_holdoff (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (holdoff_d),
      .q    (holdoff_q),
      .err  (rx_err[3])
  );

  rsf_preg #(
      .WIDTH(2 * RSF_NUM_EP)
  ) u_known (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({restarting_d, known_d}),
      .q    ({restarting_q, known_q}),
      .err  (rx_err[1])
  );

  rsf_preg #(
      .WIDTH(1)
  ) u_stale (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (stale_d),
      .q    (stale_evt),
      .err  (rx_err[4])
  );

  // received cell stage
  assign rx_s1_d = {
    rx_accept && !rx_restart_bit,
    rx_accept && rx_restart_bit && rx_first_restart,
    spr_ctl_rx_src,
    spr_ctl_rx_payload[LaneBits-1:0]
  };

  rsf_preg #(
      .WIDTH(RxW)
  ) u_rx_s1 (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (rx_s1_d),
      .q    (rx_s1_q),
      .err  (rx_err[2])
  );

  assign rx_valid = rx_s1_q[RxW-1] && !clear;
  assign restart_valid = rx_s1_q[RxW-2] && !clear;
  assign rx_peer = rx_s1_q[LaneBits+:RSF_EP_W];
  assign restart_peer = rx_peer;
  assign rx_lanes = rx_s1_q[LaneBits-1:0];

  generate
    for (c = 0; c < RSF_NUM_CLASSES; c = c + 1) begin : g_rx_lane
      localparam integer Base = c * RSF_CTL_LANE_W;

      assign rx_req_valid[c] = rx_lanes[Base+RSF_CTL_REQ_VALID];
      assign rx_req_sync[c] = rx_lanes[Base+RSF_CTL_REQ_SYNC];
      assign rx_req_epoch[c*RSF_EPOCH_W+:RSF_EPOCH_W] =
          rx_lanes[Base+RSF_CTL_REQ_EPOCH_LO+:RSF_EPOCH_W];
      assign rx_req_backlog[c*RSF_SEQ_W+:RSF_SEQ_W] = rx_lanes[Base+RSF_CTL_REQ_BACKLOG_LO+:RSF_SEQ_W];
      assign rx_req_next[c*RSF_SEQ_W+:RSF_SEQ_W] = rx_lanes[Base+RSF_CTL_REQ_NEXT_LO+:RSF_SEQ_W];
      assign rx_req_end[c*RSF_SEQ_W+:RSF_SEQ_W] = rx_lanes[Base+RSF_CTL_REQ_END_LO+:RSF_SEQ_W];
      assign rx_gnt_valid[c] = rx_lanes[Base+RSF_CTL_GNT_VALID];
      assign rx_gnt_resync[c] = rx_lanes[Base+RSF_CTL_GNT_RESYNC];
      assign rx_gnt_epoch[c*RSF_EPOCH_W+:RSF_EPOCH_W] =
          rx_lanes[Base+RSF_CTL_GNT_EPOCH_LO+:RSF_EPOCH_W];
      assign rx_gnt_limit[c*RSF_SEQ_W+:RSF_SEQ_W] = rx_lanes[Base+RSF_CTL_GNT_LIMIT_LO+:RSF_SEQ_W];
    end
  endgenerate

  // restart announcement rounds, one plane every 64 cycles
  assign announce_d  = quiet ? announce_q + 1'b1 : {AnnounceW{1'b0}};
  assign round_start = quiet && (announce_q[RoundW-1:0] == {RoundW{1'b0}});
  assign round_plane = announce_q[AnnounceW-1:RoundW];

  rsf_preg #(
      .WIDTH(AnnounceW)
  ) u_announce (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (announce_d),
      .q    (announce_q),
      .err  (tx_err[0])
  );

  // pending cells and per-peer timers
  assign refresh_level = (csr_refresh > RefreshMargin) ? csr_refresh - RefreshMargin :
                         {RSF_TMO_W{1'b0}};
  assign taken = busy && loaded && spr_ctl_ready;

  generate
    for (e = 0; e < RSF_NUM_EP; e = e + 1) begin : g_pend
      wire [RSF_TMO_W-1:0] timer;
      wire                 sent_here;

      assign timer = timer_q[e*RSF_TMO_W+:RSF_TMO_W];
      assign sent_here = taken && (offer_peer == e[RSF_EP_W-1:0]);

      // During the quiet period only the announcement rounds queue a cell.
      assign trigger[e] = quiet ? (round_start && spr_plane_active[round_plane]) :
          (run && ((|src_trigger[e*RSF_NUM_CLASSES+:RSF_NUM_CLASSES]) || dst_trigger[e] ||
                   sch_trigger[e] || (timer >= refresh_level)));
      assign pend_d[e] = peer_enabled[e] && !clear && (trigger[e] || (pend_q[e] && !sent_here));
      assign timer_d[e*RSF_TMO_W+:RSF_TMO_W] = sent_here ? {RSF_TMO_W{1'b0}} :
                                               (timer == TimerMax) ? timer : timer + 1'b1;
      assign eligible[e] = pend_q[e] && (timer >= MinGap);
    end
  endgenerate

  rsf_preg #(
      .WIDTH(RSF_NUM_EP)
  ) u_pend (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (pend_d),
      .q    (pend_q),
      .err  (tx_err[1])
  );

  rsf_preg #(
      .WIDTH      (RSF_NUM_EP * RSF_TMO_W),
      .RESET_VALUE({RSF_NUM_EP{TimerMax}})
  ) u_timer (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (timer_d),
      .q    (timer_q),
      .err  (tx_err[2])
  );

  // pick a peer when nothing is offered
  rsf_rr_arb #(
      .N    (RSF_NUM_EP),
      .IDX_W(RSF_EP_W)
  ) u_peer_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .lat      (lat),
      .req      (eligible),
      .advance  (pick),
      .grant    (unused_peer_grant),
      .grant_idx(pick_idx),
      .any      (pick_any),
      .err      (tx_err[3])
  );

  assign pick = pick_any && !busy && !clear && !sm_kill && (run || quiet);

  // offer: {busy, loaded, peer, plane}
  assign busy = offer_q[RSF_EP_W+RSF_PLANE_W+1];
  assign loaded = offer_q[RSF_EP_W+RSF_PLANE_W];
  assign offer_peer = offer_q[RSF_PLANE_W+:RSF_EP_W];
  assign offer_plane = offer_q[RSF_PLANE_W-1:0];
  assign offer_d = clear ? {(2 + RSF_EP_W + RSF_PLANE_W) {1'b0}} :
                   pick ? {1'b1, 1'b0, pick_idx, round_plane} :
                   taken ? {(2 + RSF_EP_W + RSF_PLANE_W) {1'b0}} :
                   {busy, busy, offer_peer, offer_plane};

  rsf_preg #(
      .WIDTH(2 + RSF_EP_W + RSF_PLANE_W)
  ) u_offer (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (offer_d),
      .q    (offer_q),
      .err  (tx_err[4])
  );

  // payload from live state, rebuilt every cycle of the offer
  always @* begin : p_body
    integer k;
    integer flow;
    body_d = {BodyW{1'b0}};
    for (k = 0; k < RSF_NUM_CLASSES; k = k + 1) begin
      flow = offer_peer * RSF_NUM_CLASSES + k;
      body_d[k*RSF_CTL_LANE_W+RSF_CTL_REQ_VALID] = run && src_req_valid[flow];
      body_d[k*RSF_CTL_LANE_W+RSF_CTL_REQ_SYNC] = src_req_sync[flow];
      body_d[k*RSF_CTL_LANE_W+RSF_CTL_REQ_EPOCH_LO+:RSF_EPOCH_W] =
          src_req_epoch[flow*RSF_EPOCH_W+:RSF_EPOCH_W];
      body_d[k*RSF_CTL_LANE_W+RSF_CTL_REQ_BACKLOG_LO+:RSF_SEQ_W] =
          ing_voq_cells[flow*RSF_VOQ_CNT_W+:RSF_VOQ_CNT_W];
      body_d[k*RSF_CTL_LANE_W+RSF_CTL_REQ_NEXT_LO+:RSF_SEQ_W] =
          src_next_seq[flow*RSF_SEQ_W+:RSF_SEQ_W];
      body_d[k*RSF_CTL_LANE_W+RSF_CTL_REQ_END_LO+:RSF_SEQ_W] =
          src_req_end[flow*RSF_SEQ_W+:RSF_SEQ_W];
      body_d[k*RSF_CTL_LANE_W+RSF_CTL_GNT_VALID] = run && (win_synced[flow] || win_resync[flow]);
      body_d[k*RSF_CTL_LANE_W+RSF_CTL_GNT_RESYNC] = run && win_resync[flow];
      body_d[k*RSF_CTL_LANE_W+RSF_CTL_GNT_EPOCH_LO+:RSF_EPOCH_W] =
          win_epoch[flow*RSF_EPOCH_W+:RSF_EPOCH_W];
      body_d[k*RSF_CTL_LANE_W+RSF_CTL_GNT_LIMIT_LO+:RSF_SEQ_W] =
          win_limit[flow*RSF_SEQ_W+:RSF_SEQ_W];
    end
    body_d[RSF_CTL_RESTART] = quiet;
    body_d[RSF_CTL_RXMASK_LO+:RSF_NUM_PLANES] = spr_plane_active;
  end

  rsf_preg #(
      .WIDTH(BodyW)
  ) u_body (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (busy),
      .d    (body_d),
      .q    (body_q),
      .err  (tx_err[5])
  );

  assign crd_ctl_valid = busy && loaded;
  assign crd_ctl_peer = offer_peer;
  assign crd_ctl_payload = {{(RSF_CTL_BODY_W - BodyW) {1'b0}}, body_q};
  assign crd_ctl_plane_mask = body_q[RSF_CTL_RESTART] ?
                              ({{(RSF_NUM_PLANES - 1) {1'b0}}, 1'b1} << offer_plane) :
                              spr_plane_active;

  // what spr took
  assign sent_valid = taken;
  assign sent_peer = offer_peer;

  generate
    for (c = 0; c < RSF_NUM_CLASSES; c = c + 1) begin : g_sent
      assign sent_limit[c*RSF_SEQ_W+:RSF_SEQ_W] =
          body_q[c*RSF_CTL_LANE_W+RSF_CTL_GNT_LIMIT_LO+:RSF_SEQ_W];
      assign sent_resync[c] = body_q[c*RSF_CTL_LANE_W+RSF_CTL_GNT_RESYNC];
    end
  endgenerate

  assign msg_parity_err = (|rx_err) | (|tx_err);
  assign msg_tvec_err   = rx_cmp_err;

endmodule
