// Control cells in both directions. The receive side is rsf_crd_rx.
// Outgoing cells are one pending bit per peer, picked round robin at least
// 32 cycles apart, and the payload is read lane by lane from the lane tables
// the pipelines keep. A peer whose refresh is owed is picked ahead of the
// others, and its cell is flagged so that rsf_spr sends it ahead of data.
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
    spr_plane_rx_mask,
    spr_plane_active,
    spr_tx_credit_wait,
    spr_ctl_rx_valid,
    spr_ctl_rx_src,
    spr_ctl_rx_seq,
    spr_ctl_rx_payload,
    spr_ctl_ready,
    crd_ctl_valid,
    crd_ctl_peer,
    crd_ctl_plane_mask,
    crd_ctl_refresh,
    crd_ctl_payload,
    crd_peer_upd_valid,
    crd_peer_upd_peer,
    crd_peer_upd_rx_mask,
    crd_peer_upd_tx_mask,
    crd_peer_upd_restart,
    crd_peer_upd_echoed,
    crd_peer_upd_open,
    crd_peer_lost,
    lane_peer,
    src_lane_valid,
    src_lane_bits,
    src_lane_done,
    dst_lane_valid,
    dst_lane_bits,
    dst_lane_done,
    unsync_mask,
    flow_unsync_mask,
    forget_mask,
    src_trigger_valid,
    src_trigger_peer,
    dst_trigger_valid,
    dst_trigger_peer,
    tx_rd_en,
    tx_rd_addr,
    src_tx_data,
    dst_tx_data,
    restart_evt,
    stale_evt,
    rx_overflow,
    fsm_err,
    parity_err,
    tvec_err
);

  // The shared include files hold constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  `include "rsf_cell.vh"
  `include "rsf_fsm_codes.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer GntW = 2 + RSF_EPOCH_W + RSF_SEQ_W;
  localparam integer ReqW = 2 + RSF_EPOCH_W + 3 * RSF_SEQ_W;
  localparam integer LaneBits = RSF_NUM_CLASSES * RSF_CTL_LANE_W;
  localparam integer BodyW = LaneBits + RSF_CTL_LANE_W;
  localparam integer RoundW = 6;
  localparam integer AnnounceW = RoundW + RSF_PLANE_W;
  localparam integer GapW = 6;
  localparam [GapW-1:0] MinGap = 6'd32;
  localparam integer LateW = 2;
  localparam [LateW-1:0] LateCount = 2'd2;
  localparam integer OfferW = RSF_EP_W + RSF_NUM_PLANES + 5;

  localparam [RSF_FSM_W-1:0] TxIdle = RSF_FSM_S1;
  localparam [RSF_FSM_W-1:0] TxRead = RSF_FSM_S2;
  localparam [RSF_FSM_W-1:0] TxOffer = RSF_FSM_S3;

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
  input wire [RSF_NUM_PLANES-1:0] spr_plane_rx_mask;
  input wire [RSF_NUM_PLANES-1:0] spr_plane_active;
  input wire [RSF_NUM_PLANES-1:0] spr_tx_credit_wait;
  input wire spr_ctl_rx_valid;
  input wire [RSF_EP_W-1:0] spr_ctl_rx_src;
  input wire [RSF_SEQ_W-1:0] spr_ctl_rx_seq;
  input wire [RSF_CTL_BODY_W-1:0] spr_ctl_rx_payload;
  input wire spr_ctl_ready;
  output wire crd_ctl_valid;
  output wire [RSF_EP_W-1:0] crd_ctl_peer;
  output wire [RSF_NUM_PLANES-1:0] crd_ctl_plane_mask;
  output wire crd_ctl_refresh;
  output wire [RSF_CTL_BODY_W-1:0] crd_ctl_payload;
  output wire crd_peer_upd_valid;
  output wire [RSF_EP_W-1:0] crd_peer_upd_peer;
  output wire [RSF_NUM_PLANES-1:0] crd_peer_upd_rx_mask;
  output wire [RSF_NUM_PLANES-1:0] crd_peer_upd_tx_mask;
  output wire crd_peer_upd_restart;
  output wire crd_peer_upd_echoed;
  output wire [RSF_NUM_PLANES-1:0] crd_peer_upd_open;
  output wire [RSF_NUM_EP-1:0] crd_peer_lost;
  output wire [RSF_EP_W-1:0] lane_peer;
  output wire src_lane_valid;
  output wire [RSF_NUM_CLASSES*GntW-1:0] src_lane_bits;
  input wire src_lane_done;
  output wire dst_lane_valid;
  output wire [RSF_NUM_CLASSES*ReqW-1:0] dst_lane_bits;
  input wire dst_lane_done;
  output wire [RSF_NUM_EP-1:0] unsync_mask;
  output wire [RSF_NUM_EP-1:0] flow_unsync_mask;
  output wire [RSF_NUM_EP-1:0] forget_mask;
  input wire src_trigger_valid;
  input wire [RSF_EP_W-1:0] src_trigger_peer;
  input wire dst_trigger_valid;
  input wire [RSF_EP_W-1:0] dst_trigger_peer;
  output wire tx_rd_en;
  output wire [RSF_VOQ_W-1:0] tx_rd_addr;
  input wire [ReqW-1:0] src_tx_data;
  input wire [GntW-1:0] dst_tx_data;
  output wire restart_evt;
  output wire stale_evt;
  output wire rx_overflow;
  output wire fsm_err;
  output wire parity_err;
  output wire tvec_err;

  // Receive side
  wire [            RSF_NUM_EP-1:0] peer_enabled;
  wire [            RSF_NUM_EP-1:0] peer_blocked;
  wire [          4*RSF_NUM_EP-1:0] peer_rx_mask_q;
  wire                              refresh_tick;
  wire [RSF_EPOCH_W*RSF_NUM_EP-1:0] echo_epoch_q;
  wire [            RSF_NUM_EP-1:0] echo_valid_q;

  // Transmit
  wire [      2*RSF_NUM_PLANES-1:0] masks_q;
  wire                              masks_moved;
  wire                              active_gained;
  wire [           RSF_EPOCH_W-1:0] mask_epoch_q;
  wire                              was_quiet_q;
  wire [            RSF_NUM_EP-1:0] pend_q;
  reg  [            RSF_NUM_EP-1:0] pend_d;
  wire [       GapW*RSF_NUM_EP-1:0] gap_q;
  reg  [       GapW*RSF_NUM_EP-1:0] gap_d;
  reg  [            RSF_NUM_EP-1:0] eligible;
  wire [            RSF_NUM_EP-1:0] owed_q;
  reg  [            RSF_NUM_EP-1:0] owed_d;
  wire [            RSF_NUM_EP-1:0] owed_eligible;
  wire [             AnnounceW-1:0] announce_q;
  wire [             AnnounceW-1:0] announce_d;
  wire                              round_start;
  wire [           RSF_PLANE_W-1:0] round_plane;
  wire [            RSF_NUM_EP-1:0] unused_pick_onehot;
  wire [            RSF_NUM_EP-1:0] unused_owed_onehot;
  wire [              RSF_EP_W-1:0] pick_idx;
  wire [              RSF_EP_W-1:0] plain_idx;
  wire [              RSF_EP_W-1:0] owed_idx;
  wire                              pick_any;
  wire                              owed_any;
  wire                              pick;
  wire                              taken;
  wire [             RSF_FSM_W-1:0] tx_state_q;
  reg  [             RSF_FSM_W-1:0] tx_state_d;
  reg                               tx_bad;
  wire [                OfferW-1:0] offer_q;
  reg  [                OfferW-1:0] offer_d;
  wire                              offer_late;
  wire                              offer_owed;
  wire [              RSF_EP_W-1:0] offer_peer;
  wire [        RSF_NUM_PLANES-1:0] offer_planes;
  wire [        RSF_NUM_PLANES-1:0] offer_peer_mask;
  wire [        RSF_NUM_PLANES-1:0] offer_reach;
  wire [        RSF_NUM_PLANES-1:0] offer_usable;
  wire                              offer_blocked;
  reg                               give_way;
  wire [                       2:0] offer_step;
  wire [                 BodyW-1:0] body_q;
  reg  [                 BodyW-1:0] body_d;
  wire [        RSF_NUM_PLANES-1:0] pick_planes;
  wire [        RSF_NUM_PLANES-1:0] pick_peer_mask;
  wire [        RSF_NUM_PLANES-1:0] pick_reach;
  wire [        RSF_NUM_PLANES-1:0] pick_usable;
  reg  [        RSF_NUM_PLANES-1:0] pick_one;
  wire [           RSF_PLANE_W-1:0] pick_turn;
  reg  [           RSF_PLANE_W-1:0] pick_next;
  wire [RSF_NUM_EP*RSF_PLANE_W-1:0] turn_q;
  reg  [RSF_NUM_EP*RSF_PLANE_W-1:0] turn_d;
  wire [      LateW*RSF_NUM_EP-1:0] late_q;
  reg  [      LateW*RSF_NUM_EP-1:0] late_d;
  reg  [            RSF_NUM_EP-1:0] late;
  wire                              pick_late;
  wire [                      12:0] reg_err;


  genvar e;

  // enabled peers, and those whose every plane waits for a link credit
  generate
    for (e = 0; e < RSF_NUM_EP; e = e + 1) begin : g_peer
      wire [RSF_NUM_PLANES-1:0] heard;
      wire [RSF_NUM_PLANES-1:0] reach;

      assign peer_enabled[e] = ({1'b0, e[RSF_EP_W-1:0]} < csr_ep_count) && csr_peer_en[e] &&
                               (csr_ep_id != e[RSF_EP_W-1:0]);

      assign heard = peer_rx_mask_q[e*4+:4] & spr_plane_active;
      assign reach = (heard != {RSF_NUM_PLANES{1'b0}}) ? heard : spr_plane_active;
      assign peer_blocked[e] = (reach != {RSF_NUM_PLANES{1'b0}}) &&
                               ((reach & ~spr_tx_credit_wait) == {RSF_NUM_PLANES{1'b0}});
    end
  endgenerate

  rsf_crd_rx u_rx (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lat                 (lat),
      .tv_req              (tv_req),
      .run                 (run),
      .clear               (clear),
      .csr_refresh         (csr_refresh),
      .csr_quiet           (csr_quiet),
      .peer_enabled        (peer_enabled),
      .spr_ctl_rx_valid    (spr_ctl_rx_valid),
      .spr_ctl_rx_src      (spr_ctl_rx_src),
      .spr_ctl_rx_seq      (spr_ctl_rx_seq),
      .spr_ctl_rx_payload  (spr_ctl_rx_payload),
      .crd_peer_upd_valid  (crd_peer_upd_valid),
      .crd_peer_upd_peer   (crd_peer_upd_peer),
      .crd_peer_upd_rx_mask(crd_peer_upd_rx_mask),
      .crd_peer_upd_tx_mask(crd_peer_upd_tx_mask),
      .crd_peer_upd_restart(crd_peer_upd_restart),
      .crd_peer_upd_echoed (crd_peer_upd_echoed),
      .crd_peer_upd_open   (crd_peer_upd_open),
      .crd_peer_lost       (crd_peer_lost),
      .mask_epoch          (mask_epoch_q),
      .open_planes         (spr_plane_active & masks_q[0+:RSF_NUM_PLANES]),
      .echo_epoch_q        (echo_epoch_q),
      .echo_valid_q        (echo_valid_q),
      .peer_rx_mask_q      (peer_rx_mask_q),
      .refresh_tick        (refresh_tick),
      .lane_peer           (lane_peer),
      .src_lane_valid      (src_lane_valid),
      .src_lane_bits       (src_lane_bits),
      .src_lane_done       (src_lane_done),
      .dst_lane_valid      (dst_lane_valid),
      .dst_lane_bits       (dst_lane_bits),
      .dst_lane_done       (dst_lane_done),
      .unsync_mask         (unsync_mask),
      .flow_unsync_mask    (flow_unsync_mask),
      .forget_mask         (forget_mask),
      .restart_evt         (restart_evt),
      .stale_evt           (stale_evt),
      .rx_overflow         (rx_overflow),
      .parity_err          (reg_err[0]),
      .tvec_err            (tvec_err)
  );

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
      .err  (reg_err[1])
  );

  // a change of our own masks is announced to every peer
  rsf_preg #(
      .WIDTH(2 * RSF_NUM_PLANES + 1)
  ) u_masks (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({quiet, spr_plane_rx_mask, spr_plane_active}),
      .q    ({was_quiet_q, masks_q}),
      .err  (reg_err[2])
  );

  assign masks_moved   = masks_q != {spr_plane_rx_mask, spr_plane_active};

  // Mask epoch, one step for every cycle in which the active planes gained
  // one. While it holds, the active planes have only shrunk since any
  // control cell that carried it.
  assign active_gained = |(spr_plane_active & ~masks_q[0+:RSF_NUM_PLANES]);

  rsf_preg #(
      .WIDTH(RSF_EPOCH_W)
  ) u_mask_epoch (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (active_gained),
      .d    (mask_epoch_q + 1'b1),
      .q    (mask_epoch_q),
      .err  (reg_err[9])
  );

  // pending cells and spacing per peer
  assign taken = crd_ctl_valid && spr_ctl_ready;

  always @* begin : p_pend
    integer k;
    pend_d = pend_q;
    gap_d  = gap_q;
    for (k = 0; k < RSF_NUM_EP; k = k + 1) begin
      if (gap_q[k*GapW+:GapW] != MinGap) begin
        gap_d[k*GapW+:GapW] = gap_q[k*GapW+:GapW] + 1'b1;
      end
      // During the quiet period only the announcement rounds queue a cell.
      // Its end queues one to every peer, so the first sync requests do not
      // wait for the refresh.
      if (quiet ? (round_start && spr_plane_active[round_plane]) :
                  (run && (refresh_tick || masks_moved || was_quiet_q))) begin
        pend_d[k] = 1'b1;
      end
      // A peer that only a waiting link can reach keeps its pending and owed
      // bits and is passed over, so it cannot hold the cells of the others.
      eligible[k] = (pend_q[k] || owed_q[k] || late[k]) && (gap_q[k*GapW+:GapW] == MinGap) &&
                    (quiet || !peer_blocked[k]);
    end
    if (run && src_trigger_valid) begin
      pend_d[src_trigger_peer] = 1'b1;
    end
    if (run && dst_trigger_valid) begin
      pend_d[dst_trigger_peer] = 1'b1;
    end
    if (pick) begin
      pend_d[pick_idx] = 1'b0;
    end
    if (give_way) begin
      pend_d[offer_peer] = 1'b1;
    end
    if (taken) begin
      gap_d[offer_peer*GapW+:GapW] = {GapW{1'b0}};
    end
    pend_d = pend_d & peer_enabled;
    if (clear) begin
      pend_d = {RSF_NUM_EP{1'b0}};
    end
  end

  // Refresh owed per peer. Every refresh tick, and the end of the quiet
  // period, marks all peers owed. Under full load a cell that gives way to
  // data waits up to eight slots of its plane, so without this fifteen
  // peers would get one each only every couple of thousand cycles.
  //
  // Only a cell picked as owed pays the refresh off. A cell picked before
  // the tick still goes first once its peer is owed, but if it paid, that
  // peer would leave its place in the owed order and its next refresh could
  // come a whole round of owed cells later than REFRESH.
  always @* begin : p_owed
    owed_d = owed_q;
    if (run && (refresh_tick || was_quiet_q)) begin
      owed_d = {RSF_NUM_EP{1'b1}};
    end
    if (taken && offer_owed && !offer_late) begin
      owed_d[offer_peer] = 1'b0;
    end
    owed_d = owed_d & peer_enabled;
    if (clear || !run) begin
      owed_d = {RSF_NUM_EP{1'b0}};
    end
  end

  rsf_preg #(
      .WIDTH(RSF_NUM_EP)
  ) u_owed (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (owed_d),
      .q    (owed_q),
      .err  (reg_err[10])
  );

  rsf_preg #(
      .WIDTH      (RSF_NUM_EP * (GapW + 1)),
      .RESET_VALUE({{RSF_NUM_EP{MinGap}}, {RSF_NUM_EP{1'b0}}})
  ) u_pend (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({gap_d, pend_d}),
      .q    ({gap_q, pend_q}),
      .err  (reg_err[3])
  );

  // Announcements still owed after the quiet period. A peer that was not
  // enabled at any round start heard none, and it still holds the control
  // sequence of our previous life. Once it is enabled again it gets two
  // announcements before any other cell, two in case a plane loses one.
  always @* begin : p_late
    integer k;
    late_d = late_q;
    for (k = 0; k < RSF_NUM_EP; k = k + 1) begin
      late[k] = run && peer_enabled[k] && (late_q[k*LateW+:LateW] != {LateW{1'b0}});
    end
    if (quiet && !was_quiet_q) begin
      late_d = {RSF_NUM_EP{LateCount}};
    end
    if (taken && body_q[RSF_CTL_RESTART]) begin
      late_d[offer_peer*LateW+:LateW] = offer_late ? late_q[offer_peer*LateW+:LateW] - 1'b1 :
                                                     {LateW{1'b0}};
    end
  end

  rsf_preg #(
      .WIDTH(LateW * RSF_NUM_EP)
  ) u_late (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (late_d),
      .q    (late_q),
      .err  (reg_err[12])
  );

  // Owed peers have their own pointer, so the cells that go between two
  // ticks do not reshuffle the order in which the owed ones are served.
  assign owed_eligible = eligible & owed_q;

  rsf_rr_arb #(
      .N    (RSF_NUM_EP),
      .IDX_W(RSF_EP_W)
  ) u_peer_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .lat      (lat),
      .req      (eligible),
      .advance  (pick && !owed_any),
      .grant    (unused_pick_onehot),
      .grant_idx(plain_idx),
      .any      (pick_any),
      .err      (reg_err[4])
  );

  rsf_rr_arb #(
      .N    (RSF_NUM_EP),
      .IDX_W(RSF_EP_W)
  ) u_owed_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .lat      (lat),
      .req      (owed_eligible),
      .advance  (pick && owed_any),
      .grant    (unused_owed_onehot),
      .grant_idx(owed_idx),
      .any      (owed_any),
      .err      (reg_err[11])
  );

  assign pick_idx = owed_any ? owed_idx : plain_idx;
  assign pick_late = late[pick_idx];
  assign pick = pick_any && (tx_state_q == TxIdle) && !clear && !sm_kill && (run || quiet);

  // Control cells go on the planes both ends can use, and an announcement
  // on the plane of its round. A plane whose transmitter waits for a link
  // credit is passed over while another one can take the cell.
  assign pick_peer_mask = peer_rx_mask_q[pick_idx*4+:4] & spr_plane_active;
  assign pick_reach = (pick_peer_mask != {RSF_NUM_PLANES{1'b0}}) ? pick_peer_mask :
                      spr_plane_active;
  assign pick_usable = ((pick_reach & ~spr_tx_credit_wait) != {RSF_NUM_PLANES{1'b0}}) ?
                       (pick_reach & ~spr_tx_credit_wait) : pick_reach;
  assign pick_planes = quiet ? ({{(RSF_NUM_PLANES - 1) {1'b0}}, 1'b1} << round_plane) : pick_one;

  // transmit state machine: read four lanes of both tables, then offer
  assign offer_late = offer_q[RSF_EP_W+RSF_NUM_PLANES+4];
  assign offer_owed = offer_q[RSF_EP_W+RSF_NUM_PLANES+3];
  assign offer_peer = offer_q[RSF_NUM_PLANES+3+:RSF_EP_W];
  assign offer_planes = offer_q[3+:RSF_NUM_PLANES];
  assign offer_step = offer_q[2:0];

  // planes the offered cell may still take
  assign offer_peer_mask = peer_rx_mask_q[offer_peer*4+:4] & spr_plane_active;
  assign offer_reach = (offer_peer_mask != {RSF_NUM_PLANES{1'b0}}) ? offer_peer_mask :
                       spr_plane_active;
  assign offer_usable = ((offer_reach & ~spr_tx_credit_wait) != {RSF_NUM_PLANES{1'b0}}) ?
                        (offer_reach & ~spr_tx_credit_wait) : offer_reach;
  assign offer_blocked = !quiet && (offer_late || !body_q[RSF_CTL_RESTART]) &&
                         (offer_reach != {RSF_NUM_PLANES{1'b0}}) &&
                         ((offer_reach & ~spr_tx_credit_wait) == {RSF_NUM_PLANES{1'b0}});

  always @* begin
    tx_state_d = tx_state_q;
    offer_d = offer_q;
    tx_bad = 1'b0;
    give_way = 1'b0;
    case (tx_state_q)
      TxIdle: begin
        if (pick) begin
          tx_state_d = (quiet || pick_late) ? TxOffer : TxRead;
          offer_d = {pick_late, owed_any, pick_idx, pick_planes, 3'd0};
        end
      end
      TxRead: begin
        offer_d[2:0] = offer_step + 1'b1;
        if (offer_step == 3'd4) begin
          tx_state_d = TxOffer;
        end
      end
      TxOffer: begin
        if (taken) begin
          tx_state_d = TxIdle;
        end else if (offer_blocked) begin
          // Every plane the peer hears on waits for a link credit. We clear
          // the planes first and drop the offer eight cycles later, because
          // rsf_spr loads a cell four cycles after it claims it and needs
          // the offer held until then. The read step count times the wait.
          if (offer_planes != {RSF_NUM_PLANES{1'b0}}) begin
            offer_d[3+:RSF_NUM_PLANES] = {RSF_NUM_PLANES{1'b0}};
            offer_d[2:0] = 3'd0;
          end else if (offer_step == 3'd7) begin
            tx_state_d = TxIdle;
            give_way   = 1'b1;
          end else begin
            offer_d[2:0] = offer_step + 1'b1;
          end
        end else if ((offer_planes & offer_usable) == {RSF_NUM_PLANES{1'b0}}) begin
          // The planes offered went down, left the peer's receive mask or
          // wait for a link credit. A dead link stays active until
          // KA_TIMEOUT, so the offer moves to the usable planes rather than
          // hold every later control cell that long.
          offer_d[3+:RSF_NUM_PLANES] = offer_usable;
          offer_d[2:0] = 3'd0;
        end
      end
      default: begin
        tx_bad = 1'b1;
      end
    endcase
    if (clear && !tx_bad) begin
      tx_state_d = TxIdle;
    end
  end

  rsf_preg #(
      .WIDTH      (RSF_FSM_W),
      .RESET_VALUE(TxIdle)
  ) u_tx_state (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (tx_state_d),
      .q    (tx_state_q),
      .err  (reg_err[5])
  );

  rsf_preg #(
      .WIDTH(OfferW)
  ) u_offer (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (offer_d),
      .q    (offer_q),
      .err  (reg_err[6])
  );

  // One plane per cell, rotating per peer
  assign pick_turn = turn_q[pick_idx*RSF_PLANE_W+:RSF_PLANE_W];

  always @* begin : p_turn
    integer k;
    reg [RSF_PLANE_W-1:0] plane;
    reg found;
    pick_one = {RSF_NUM_PLANES{1'b0}};
    pick_next = pick_turn;
    found = 1'b0;
    for (k = 0; k < RSF_NUM_PLANES; k = k + 1) begin
      plane = pick_turn + k[RSF_PLANE_W-1:0];
      if (!found && pick_usable[plane]) begin
        pick_one[plane] = 1'b1;
        pick_next = plane + 1'b1;
        found = 1'b1;
      end
    end
    turn_d = turn_q;
    turn_d[pick_idx*RSF_PLANE_W+:RSF_PLANE_W] = pick_next;
  end

  rsf_preg #(
      .WIDTH(RSF_NUM_EP * RSF_PLANE_W)
  ) u_turn (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (pick && !quiet),
      .d    (turn_d),
      .q    (turn_q),
      .err  (reg_err[7])
  );

  assign tx_rd_en   = (tx_state_q == TxRead) && (offer_step < 3'd4);
  assign tx_rd_addr = {offer_peer, offer_step[RSF_CLASS_W-1:0]};

  // payload, one lane per cycle as the reads return
  always @* begin : p_body
    integer k;
    body_d = body_q;
    if (tx_state_q == TxIdle) begin
      body_d = {BodyW{1'b0}};
      body_d[RSF_CTL_RESTART] = quiet || pick_late;
    end
    for (k = 0; k < RSF_NUM_CLASSES; k = k + 1) begin
      if ((tx_state_q == TxRead) && ({29'd0, offer_step} == k + 1)) begin
        body_d[k*RSF_CTL_LANE_W+RSF_CTL_REQ_VALID] = run && src_tx_data[ReqW-1];
        body_d[k*RSF_CTL_LANE_W+RSF_CTL_REQ_SYNC] = src_tx_data[ReqW-2];
        body_d[k*RSF_CTL_LANE_W+RSF_CTL_REQ_EPOCH_LO+:RSF_EPOCH_W] =
            src_tx_data[3*RSF_SEQ_W+:RSF_EPOCH_W];
        body_d[k*RSF_CTL_LANE_W+RSF_CTL_REQ_BACKLOG_LO+:RSF_SEQ_W] =
            src_tx_data[2*RSF_SEQ_W+:RSF_SEQ_W];
        body_d[k*RSF_CTL_LANE_W+RSF_CTL_REQ_NEXT_LO+:RSF_SEQ_W] = src_tx_data[RSF_SEQ_W+:RSF_SEQ_W];
        body_d[k*RSF_CTL_LANE_W+RSF_CTL_REQ_END_LO+:RSF_SEQ_W] = src_tx_data[0+:RSF_SEQ_W];
        body_d[k*RSF_CTL_LANE_W+RSF_CTL_GNT_VALID] = run && dst_tx_data[GntW-1];
        body_d[k*RSF_CTL_LANE_W+RSF_CTL_GNT_RESYNC] = run && dst_tx_data[GntW-2];
        body_d[k*RSF_CTL_LANE_W+RSF_CTL_GNT_EPOCH_LO+:RSF_EPOCH_W] =
            dst_tx_data[RSF_SEQ_W+:RSF_EPOCH_W];
        body_d[k*RSF_CTL_LANE_W+RSF_CTL_GNT_LIMIT_LO+:RSF_SEQ_W] = dst_tx_data[0+:RSF_SEQ_W];
      end
    end
  end

  rsf_preg #(
      .WIDTH(BodyW)
  ) u_body (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (tx_state_q != TxOffer),
      .d    (body_d),
      .q    (body_q),
      .err  (reg_err[8])
  );

  // An invalid state holds the offer low.
  assign crd_ctl_valid = (tx_state_q == TxOffer);
  assign crd_ctl_peer = offer_peer;
  assign crd_ctl_plane_mask = offer_planes;
  assign crd_ctl_refresh = (tx_state_q == TxOffer) && owed_q[offer_peer];
  // rsf_spr writes the transmit mask as it loads the cell, so the mask epoch
  // is added here in that same cycle. The echo is the newest one we have.
  assign crd_ctl_payload = {
    {(RSF_CTL_BODY_W - BodyW) {1'b0}},
    body_q[BodyW-1:RSF_CTL_MASK_EPOCH_HI+1],
    mask_epoch_q,
    echo_epoch_q[offer_peer*RSF_EPOCH_W+:RSF_EPOCH_W],
    echo_valid_q[offer_peer],
    body_q[RSF_CTL_ECHO_VALID-1:0]
  };

  assign fsm_err = tx_bad;
  assign parity_err = |reg_err;

endmodule
