// Bound checker for rsf_crd: window bound, credit space, sync and go handshakes
module rsf_crd_sva #(
    parameter int NUM_WIN = 64,
    parameter int SEQ_W   = 12,
    parameter int RES_W   = 10,
    parameter int PART_W  = 9,
    parameter int HELD_W  = 10,
    parameter int WIN_W   = 6,
    parameter int EP_W    = 4,
    parameter int VOQ_W   = 6,
    parameter int WIN_BITS = 89,
    parameter int CLASSES = 4,
    parameter int WORD_W  = CLASSES * WIN_BITS,
    parameter int RAM_W   = 56,
    parameter int GO_LAT  = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              csr_enable,
    input logic [PART_W-1:0] csr_sched_part,
    input logic              spr_go_valid,
    input logic              crd_go_done,
    input logic              crd_ctl_valid,
    input logic [  EP_W-1:0] crd_ctl_peer,
    input logic [       3:0] crd_ctl_plane_mask,
    input logic              spr_ctl_ready,
    input logic [       3:0] tx_credit_wait,
    input logic [(4<<EP_W)-1:0] peer_rx_mask,

    // refresh toward every peer
    input logic              run,
    input logic [      15:0] csr_refresh,
    input logic [       3:0] plane_active,
    input logic              sm_kill,
    input logic [(1<<EP_W)-1:0] peer_enabled,
    input logic [      63:0] crd_voq_elig,
    input logic              crd_quiet,
    input logic              announce_period,
    input logic              ctl_restart,
    input logic              crd_sync_valid,
    input logic              rob_sync_ack_valid,
    input logic [HELD_W-1:0] rob_drain_cells,
    input logic              ecc2_flag,

    // echo of the mask epoch
    input logic              clear,
    input logic              rx_echo_valid,
    input logic              ctl_echo_valid,
    input logic              upd_valid,
    input logic [  EP_W-1:0] upd_peer,
    input logic              upd_echoed,
    input logic [       3:0] upd_open,

    // destination pipeline
    input logic              init_scan,
    input logic [ RES_W-1:0] reserved,
    input logic              sync_busy,
    input logic              s3_write,
    input logic [  EP_W-1:0] s3_idx,
    input logic [WORD_W-1:0] s3_word,
    input logic              s1_check,
    input logic [       1:0] ram_double,
    input logic [ RAM_W-1:0] grant_mem0 [NUM_WIN/CLASSES],
    input logic [ RAM_W-1:0] grant_mem1 [NUM_WIN/CLASSES],
    input logic [ RAM_W-1:0] grant_mem2 [NUM_WIN/CLASSES],
    input logic [ RAM_W-1:0] grant_mem3 [NUM_WIN/CLASSES],

    // queues that have no backpressure
    input logic ing_overflow,
    input logic rx_overflow,
    input logic free_overflow,
    input logic list_overflow
);

  localparam int Window = 64;
  localparam int CreditCells = 512;

  int unsigned             held_sum;
  int unsigned             space;
  logic                    part_raised_q;
  logic                    sync_open_q;
  logic        [      2:0] scan_tail_q;
  logic        [SEQ_W-1:0] word_limit    [NUM_WIN];
  logic        [SEQ_W-1:0] word_freed    [NUM_WIN];

  assign space = CreditCells - int'(csr_sched_part);

  // Window words as the next read will see them: the RAM, or the peer word
  // being written this cycle. The grant part of class c is in grant_mem<c>.
  function automatic logic [RAM_W-1:0] grant_part(int w);
    case (w % CLASSES)
      0: return grant_mem0[w/CLASSES];
      1: return grant_mem1[w/CLASSES];
      2: return grant_mem2[w/CLASSES];
      default: return grant_mem3[w/CLASSES];
    endcase
  endfunction

  always_comb begin
    held_sum = 0;
    for (int w = 0; w < NUM_WIN; w++) begin
      if (s3_write && s3_idx == EP_W'(w / CLASSES)) begin
        word_limit[w] = s3_word[(w%CLASSES)*WIN_BITS+:SEQ_W];
        word_freed[w] = s3_word[(w%CLASSES)*WIN_BITS+SEQ_W+:SEQ_W];
      end else begin
        word_limit[w] = grant_part(w)[0+:SEQ_W];
        word_freed[w] = grant_part(w)[SEQ_W+:SEQ_W];
      end
      held_sum += int'(SEQ_W'(word_limit[w] - word_freed[w]));
    end
  end

  // A larger scheduled partition can leave more credit out than the new
  // space until the windows drain, so the space check waits for that.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) part_raised_q <= 1'b0;
    else if (csr_sched_part > $past(csr_sched_part)) part_raised_q <= 1'b1;
    else if (int'(reserved) <= space) part_raised_q <= 1'b0;
  end

  // Every write of a synced window keeps limit - freed within the window.
  for (genvar c = 0; c < CLASSES; c++) begin : g_bound
    a_window_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        (s3_write && s3_word[c*WIN_BITS+27]) |->
        (SEQ_W'(s3_word[c*WIN_BITS+:SEQ_W] - s3_word[c*WIN_BITS+SEQ_W+:SEQ_W]) <= SEQ_W'(Window)))
    else
      $error(
          "rsf_crd window %0d written with limit %0d freed %0d",
          s3_idx * CLASSES + c,
          s3_word[c*WIN_BITS+:SEQ_W],
          s3_word[c*WIN_BITS+SEQ_W+:SEQ_W]
      );
  end

  // The scan after reset writes its last words three cycles after it ends.
  // The scan after a disable drops every window's reservation in s2 like any
  // other drop, so the sum holds through it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scan_tail_q <= 3'd7;
    else if (init_scan) scan_tail_q <= 3'd4;
    else if (scan_tail_q != 3'd0) scan_tail_q <= scan_tail_q - 1'b1;
  end

  a_reserved_sum :
  assert property (@(posedge clk) disable iff (!rst_n || scan_tail_q != 3'd0)
      held_sum == int'(reserved))
  else $error("rsf_crd reserved space %0d differs from the window sum %0d", reserved, held_sum);

  // While a sync waits for its ack, rob may already count the window's cells
  // as draining and the old reservation is still held, so that is skipped.
  a_credit_space :
  assert property (@(posedge clk) disable iff (!rst_n || part_raised_q)
      !sync_busy |-> (int'(reserved) + int'(rob_drain_cells) <= space))
  else
    $error(
        "rsf_crd reserved %0d and draining %0d over the credit space %0d",
        reserved,
        rob_drain_cells,
        space
    );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sync_open_q <= 1'b0;
    else if (crd_sync_valid) sync_open_q <= 1'b1;
    else if (rob_sync_ack_valid) sync_open_q <= 1'b0;
  end

  a_one_sync :
  assert property (@(posedge clk) disable iff (!rst_n || !csr_enable)
      !(crd_sync_valid && sync_open_q))
  else $error("rsf_crd second sync before rob answered the first");

  a_go_latency :
  assert property (@(posedge clk) disable iff (!rst_n) crd_go_done == $past(spr_go_valid, GO_LAT))
  else $error("rsf_crd go answer not exactly %0d cycles after the request", GO_LAT);

  a_ecc2_flag :
  assert property (@(posedge clk) disable iff (!rst_n) (s1_check && (|ram_double)) |=> ecc2_flag)
  else $error("rsf_crd uncorrectable table word without the checker flag");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ing_overflow || rx_overflow || free_overflow || list_overflow))
  else
    $error(
        "rsf_crd queue overflow: updates %0d, control cells %0d, frees %0d, active list %0d",
        ing_overflow,
        rx_overflow,
        free_overflow,
        list_overflow
    );

  // An offer may be withdrawn once its plane mask has been empty for five
  // cycles, because rsf_spr claims a cell only on a plane of the mask and
  // loads it four cycles later.
  logic [2:0] ctl_unplaned_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctl_unplaned_q <= '0;
    else if (!crd_ctl_valid || crd_ctl_plane_mask != '0) ctl_unplaned_q <= '0;
    else if (ctl_unplaned_q != 3'd7) ctl_unplaned_q <= ctl_unplaned_q + 3'd1;
  end

  a_ctl_held :
  assert property (@(posedge clk) disable iff (!rst_n || !csr_enable)
      (crd_ctl_valid && !spr_ctl_ready && !(crd_ctl_plane_mask == '0 && ctl_unplaned_q >= 3'd4))
      |=> (crd_ctl_valid && $stable(crd_ctl_peer)))
  else $error("rsf_crd control cell dropped before spr took it");

  // The hints are registered from the flow words, so they fall one cycle
  // after crd_quiet rises at a disable. rsf_spr asks for no go while quiet.
  // Peers we have accepted a control cell from since reset or the last
  // enable. An update comes one cycle after its cell is accepted, so a cell
  // offered in that cycle counts the peer already.
  logic [(1<<EP_W)-1:0] heard_q;
  logic                 heard_now;

  assign heard_now = heard_q[crd_ctl_peer] || (upd_valid && upd_peer == crd_ctl_peer);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) heard_q <= '0;
    else if (clear) heard_q <= '0;
    else if (upd_valid) heard_q[upd_peer] <= 1'b1;
  end

  a_echo_valid_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      crd_ctl_valid |-> (ctl_echo_valid == heard_now))
  else
    $error(
        "rsf_crd control cell to peer %0d with echo valid %0d, a cell from it accepted %0d",
        crd_ctl_peer,
        ctl_echo_valid,
        heard_now
    );

  a_no_open_unechoed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (upd_valid && !$past(rx_echo_valid)) |-> (!upd_echoed && upd_open == '0))
  else
    $error(
        "rsf_crd opened planes %b toward peer %0d on an echo without its valid bit",
        upd_open,
        upd_peer
    );

  // Cycles each enabled peer has gone without a control cell offered to it,
  // counted while some plane it may use has a link credit and the safety
  // monitor lets the endpoint send. A refresh tick, every REFRESH - 63
  // cycles, makes every peer owed at once, and the owed cells of the other
  // fifteen peers and the offer in hand can go first. Each of them needs at
  // most 32 cycles for its lane reads and the next slot of its plane, so we
  // allow REFRESH plus 16 * 32 cycles. An owed cell takes about 18 cycles in
  // practice, which leaves room for the one offer that waits up to 64 cycles
  // on a plane whose link has just died, until rsf_spr reports the wait. A
  // write of REFRESH starts every count again, because a gap that began under
  // a longer period is no error. The bound lags REFRESH by a cycle, so the
  // write cycle itself is judged against the old period.
  localparam int RefreshMargin = 512;

  int unsigned       unoffered_q[1<<EP_W];
  logic        [15:0] refresh_q;
  logic [(1<<EP_W)-1:0] peer_ready;

  for (genvar k = 0; k < (1 << EP_W); k++) begin : g_peer_ready
    logic [3:0] heard;
    logic [3:0] reach;
    assign heard = peer_rx_mask[k*4+:4] & plane_active;
    assign reach = (heard != '0) ? heard : plane_active;
    assign peer_ready[k] = (reach & ~tx_credit_wait) != '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < (1 << EP_W); k++) unoffered_q[k] <= 0;
      refresh_q <= '0;
    end else begin
      refresh_q <= csr_refresh;
      for (int k = 0; k < (1 << EP_W); k++) begin
        if (!run || sm_kill || !peer_enabled[k] || (crd_ctl_valid && crd_ctl_peer == EP_W'(k)) ||
            csr_refresh != refresh_q)
          unoffered_q[k] <= 0;
        else if (peer_ready[k]) unoffered_q[k] <= unoffered_q[k] + 1;
      end
    end
  end

  for (genvar k = 0; k < (1 << EP_W); k++) begin : g_refresh
    a_refresh_offered :
    assert property (@(posedge clk) disable iff (!rst_n)
        unoffered_q[k] <= int'(refresh_q) + RefreshMargin)
    else
      $error(
          "rsf_crd offered peer %0d no control cell for %0d cycles, REFRESH %0d",
          k,
          unoffered_q[k],
          refresh_q
      );
  end

  // An offer resting only on planes that wait for a link credit, or that
  // the peer cannot hear, must move within two cycles when another plane it
  // may use has a credit.
  logic [3:0] offer_reach;
  logic [3:0] offer_ready;
  logic [1:0] offer_stuck_q;

  assign offer_reach = ((peer_rx_mask[crd_ctl_peer*4+:4] & plane_active) != '0) ?
                       (peer_rx_mask[crd_ctl_peer*4+:4] & plane_active) : plane_active;
  assign offer_ready = offer_reach & ~tx_credit_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) offer_stuck_q <= '0;
    else if (!crd_ctl_valid || offer_ready == '0 || (crd_ctl_plane_mask & offer_ready) != '0)
      offer_stuck_q <= '0;
    else if (offer_stuck_q != 2'd3) offer_stuck_q <= offer_stuck_q + 2'd1;
  end

  a_offer_moves :
  assert property (@(posedge clk) disable iff (!rst_n) offer_stuck_q <= 2'd2)
  else
    $error(
        "rsf_crd kept the offer to peer %0d on planes %b while planes %b could take it",
        crd_ctl_peer,
        crd_ctl_plane_mask,
        offer_ready
    );

  // Outside the quiet period, an offer whose every usable plane waits for a
  // link credit clears its planes and is dropped eight cycles later, so it
  // is gone within ten.
  logic [3:0] offer_blocked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) offer_blocked_q <= '0;
    else if (!crd_ctl_valid || announce_period || ctl_restart || offer_reach == '0 ||
             offer_ready != '0 || spr_ctl_ready)
      offer_blocked_q <= '0;
    else if (offer_blocked_q != 4'd15) offer_blocked_q <= offer_blocked_q + 4'd1;
  end

  a_offer_gives_way :
  assert property (@(posedge clk) disable iff (!rst_n) offer_blocked_q <= 4'd10)
  else
    $error(
        "rsf_crd kept the offer to peer %0d while every plane it may use waits for a link credit",
        crd_ctl_peer
    );

  a_quiet_no_elig :
  assert property (@(posedge clk) disable iff (!rst_n)
      crd_quiet && $past(crd_quiet) |-> (crd_voq_elig == '0))
  else $error("rsf_crd VOQ eligible during the quiet period");

endmodule

bind rsf_crd rsf_crd_sva u_crd_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .csr_enable        (csr_enable),
    .csr_sched_part    (csr_sched_part),
    .spr_go_valid      (spr_go_valid),
    .crd_go_done       (crd_go_done),
    .crd_ctl_valid     (crd_ctl_valid),
    .crd_ctl_peer      (crd_ctl_peer),
    .crd_ctl_plane_mask(crd_ctl_plane_mask),
    .spr_ctl_ready     (spr_ctl_ready),
    .tx_credit_wait    (spr_tx_credit_wait),
    .peer_rx_mask      (u_msg.peer_rx_mask_q),
    .run               (run),
    .csr_refresh       (csr_refresh),
    .plane_active      (spr_plane_active),
    .sm_kill           (sm_kill),
    .peer_enabled      (u_msg.peer_enabled),
    .crd_voq_elig      (crd_voq_elig),
    .crd_quiet         (crd_quiet),
    .announce_period   (u_msg.quiet),
    .ctl_restart       (crd_ctl_payload[RSF_CTL_RESTART]),
    .crd_sync_valid    (crd_sync_valid),
    .rob_sync_ack_valid(rob_sync_ack_valid),
    .rob_drain_cells   (rob_drain_cells),
    .ecc2_flag         (crd_chk[5]),
    .clear             (clear),
    .rx_echo_valid     (spr_ctl_rx_payload[RSF_CTL_ECHO_VALID]),
    .ctl_echo_valid    (crd_ctl_payload[RSF_CTL_ECHO_VALID]),
    .upd_valid         (crd_peer_upd_valid),
    .upd_peer          (crd_peer_upd_peer),
    .upd_echoed        (crd_peer_upd_echoed),
    .upd_open          (crd_peer_upd_open),
    .init_scan         (u_dst.scan_active && u_dst.scan_init),
    .reserved          (u_dst.reserved_q),
    .sync_busy         (u_dst.sync_busy),
    .s3_write          (u_dst.s3_write),
    .s3_idx            (u_dst.s3_idx),
    .s3_word           (u_dst.s3_word),
    .s1_check          (u_dst.u_table.check),
    .ram_double        (u_dst.ram_double),
    .grant_mem0        (u_dst.u_table.u_low.mem_q),
    .grant_mem1        (u_dst.u_table.g_high[2].u_high.mem_q),
    .grant_mem2        (u_dst.u_table.g_high[4].u_high.mem_q),
    .grant_mem3        (u_dst.u_table.g_high[6].u_high.mem_q),
    .ing_overflow      (ing_overflow),
    .rx_overflow       (rx_overflow),
    .free_overflow     (free_overflow),
    .list_overflow     (list_overflow)
);
