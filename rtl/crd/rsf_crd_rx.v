// Receive side of the message block. A control cell passes the per-peer
// control sequence check and its lanes wait in a short queue until both
// pipelines have taken them. The silence and hold-off counts of every peer
// advance on shared ticks, so no peer has a wide timer of its own.
module rsf_crd_rx (
    clk,
    rst_n,
    lat,
    tv_req,
    run,
    clear,
    csr_refresh,
    csr_quiet,
    peer_enabled,
    spr_ctl_rx_valid,
    spr_ctl_rx_src,
    spr_ctl_rx_seq,
    spr_ctl_rx_payload,
    crd_peer_upd_valid,
    crd_peer_upd_peer,
    crd_peer_upd_rx_mask,
    crd_peer_upd_tx_mask,
    crd_peer_upd_restart,
    crd_peer_upd_echoed,
    crd_peer_upd_open,
    crd_peer_lost,
    mask_epoch,
    open_planes,
    echo_epoch_q,
    echo_valid_q,
    peer_rx_mask_q,
    refresh_tick,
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
    restart_evt,
    stale_evt,
    rx_overflow,
    parity_err,
    tvec_err
);

  // The shared include files hold constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  `include "rsf_cell.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer GntW = 2 + RSF_EPOCH_W + RSF_SEQ_W;
  localparam integer ReqW = 2 + RSF_EPOCH_W + 3 * RSF_SEQ_W;
  localparam integer EntryW = RSF_EP_W + RSF_NUM_CLASSES * (GntW + ReqW);
  localparam [RSF_TMO_W-1:0] RefreshMargin = 64;
  localparam [2:0] LostTicks = 3'd6;
  localparam [3:0] HoldTicks = 4'd9;
  localparam integer UpdW = 3 + RSF_EP_W + 3 * RSF_NUM_PLANES;

  input wire clk;
  input wire rst_n;
  input wire lat;
  input wire tv_req;
  input wire run;
  input wire clear;
  input wire [RSF_TMO_W-1:0] csr_refresh;
  input wire [RSF_TMO_W-1:0] csr_quiet;
  input wire [RSF_NUM_EP-1:0] peer_enabled;
  input wire spr_ctl_rx_valid;
  input wire [RSF_EP_W-1:0] spr_ctl_rx_src;
  input wire [RSF_SEQ_W-1:0] spr_ctl_rx_seq;
  input wire [RSF_CTL_BODY_W-1:0] spr_ctl_rx_payload;
  output wire crd_peer_upd_valid;
  output wire [RSF_EP_W-1:0] crd_peer_upd_peer;
  output wire [RSF_NUM_PLANES-1:0] crd_peer_upd_rx_mask;
  output wire [RSF_NUM_PLANES-1:0] crd_peer_upd_tx_mask;
  output wire crd_peer_upd_restart;
  output wire crd_peer_upd_echoed;
  output wire [RSF_NUM_PLANES-1:0] crd_peer_upd_open;
  output wire [RSF_NUM_EP-1:0] crd_peer_lost;
  input wire [RSF_EPOCH_W-1:0] mask_epoch;
  input wire [RSF_NUM_PLANES-1:0] open_planes;
  output wire [RSF_EPOCH_W*RSF_NUM_EP-1:0] echo_epoch_q;
  output wire [RSF_NUM_EP-1:0] echo_valid_q;
  output wire [4*RSF_NUM_EP-1:0] peer_rx_mask_q;
  output wire refresh_tick;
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
  output wire restart_evt;
  output wire stale_evt;
  output wire rx_overflow;
  output wire parity_err;
  output wire tvec_err;

  // Ticks
  wire [             RSF_TMO_W-1:0] refresh_tick_q;
  wire [             RSF_TMO_W-1:0] refresh_level;
  wire [             RSF_TMO_W-1:0] hold_tick_q;
  wire                              hold_tick;

  // Receive
  wire                              rx_peer_ok;
  wire                              rx_restart_bit;
  wire [             RSF_SEQ_W-1:0] rx_newest;
  wire                              rx_behind;
  wire                              rx_equal;
  wire                              rx_held;
  wire                              rx_accept;
  wire                              rx_first_restart;
  wire                              stale_d;
  wire [  RSF_NUM_EP*RSF_SEQ_W-1:0] newest_q;
  reg  [  RSF_NUM_EP*RSF_SEQ_W-1:0] newest_d;
  wire [            RSF_NUM_EP-1:0] known_q;
  reg  [            RSF_NUM_EP-1:0] known_d;
  wire [            RSF_NUM_EP-1:0] restarting_q;
  reg  [            RSF_NUM_EP-1:0] restarting_d;
  wire [          4*RSF_NUM_EP-1:0] hold_q;
  reg  [          4*RSF_NUM_EP-1:0] hold_d;
  wire [          3*RSF_NUM_EP-1:0] silent_q;
  reg  [          3*RSF_NUM_EP-1:0] silent_d;
  wire [            RSF_NUM_EP-1:0] lost_q;
  reg  [            RSF_NUM_EP-1:0] lost_d;
  reg  [            RSF_NUM_EP-1:0] unsync_d;
  wire [            RSF_NUM_EP-1:0] unsync_q;
  reg  [            RSF_NUM_EP-1:0] forget_d;
  wire [            RSF_NUM_EP-1:0] enabled_q;
  wire [            RSF_NUM_EP-1:0] stopped_d;
  wire [            RSF_NUM_EP-1:0] stopped_q;
  wire [            RSF_NUM_EP-1:0] forget_q;
  reg  [          4*RSF_NUM_EP-1:0] peer_rx_mask_d;
  wire [                EntryW-1:0] entry_in;
  wire [                EntryW-1:0] entry_head;
  wire                              entry_full;
  wire                              entry_empty;
  wire                              entry_pop;
  wire [                       2:0] unused_entry_count;
  wire [                       1:0] role_done_q;
  wire [                       1:0] role_done_d;
  reg  [RSF_EPOCH_W*RSF_NUM_EP-1:0] echo_epoch_d;
  wire                              rx_echo_match;
  wire [                  UpdW-1:0] upd_q;
  wire [                  UpdW-1:0] upd_d;

  wire                              stale_cmp_err;
  wire [                       9:0] reg_err;

  // Comparator outputs we do not need at this site
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                       3:0] unused_quiet_low;
  wire [             RSF_SEQ_W-1:0] unused_stale_diff;
  wire                              unused_stale_tv_done;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar c;

  // Shared ticks. The refresh tick comes a little before every refresh period
  // so that a cell queued by it is out in time, and the hold-off tick is a
  // sixteenth of the quiet period.
  assign refresh_level = (csr_refresh > RefreshMargin) ? csr_refresh - RefreshMargin :
                         {{(RSF_TMO_W - 1) {1'b0}}, 1'b1};
  assign refresh_tick = run && (refresh_tick_q >= refresh_level);
  assign hold_tick = hold_tick_q >= {4'b0000, csr_quiet[RSF_TMO_W-1:4]};

  rsf_preg #(
      .WIDTH(2 * RSF_TMO_W)
  ) u_ticks (
      .clk(clk),
      .rst_n(rst_n),
      .lat(lat),
      .en(1'b1),
      .d({
        (refresh_tick || !run) ? {RSF_TMO_W{1'b0}} : refresh_tick_q + 1'b1,
        hold_tick ? {RSF_TMO_W{1'b0}} : hold_tick_q + 1'b1
      }),
      .q({refresh_tick_q, hold_tick_q}),
      .err(reg_err[0])
  );

  // control sequence check
  assign rx_peer_ok = !clear && peer_enabled[spr_ctl_rx_src];
  assign rx_restart_bit = spr_ctl_rx_payload[RSF_CTL_RESTART];
  assign rx_newest = newest_q[spr_ctl_rx_src*RSF_SEQ_W+:RSF_SEQ_W];
  // A peer we counted lost may have restarted more than once while silent,
  // so its announcement always unsyncs it again.
  assign rx_first_restart = !restarting_q[spr_ctl_rx_src] || lost_q[spr_ctl_rx_src];

  rsf_seqcmp_chk u_stale_cmp (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (lat),
      .use_valid (spr_ctl_rx_valid),
      .a         (spr_ctl_rx_seq),
      .b         (rx_newest),
      .diff      (unused_stale_diff),
      .a_behind_b(rx_behind),
      .equal     (rx_equal),
      .tv_req    (tv_req),
      .err       (stale_cmp_err),
      .tv_done   (unused_stale_tv_done)
  );

  // Around a restart both lives can overlap by one plane latency. For at
  // least half the quiet period after either change we drop the other kind.
  assign rx_held = (hold_q[spr_ctl_rx_src*4+:4] != HoldTicks) &&
                   (restarting_q[spr_ctl_rx_src] != rx_restart_bit);

  // While we are quiet every normal cell is dropped without counting, since
  // it was sent to our previous life.
  assign rx_accept = spr_ctl_rx_valid && rx_peer_ok && !rx_held &&
                     (rx_restart_bit ||
                      (run && (!known_q[spr_ctl_rx_src] || (!rx_behind && !rx_equal))));
  assign stale_d = spr_ctl_rx_valid && rx_peer_ok && !rx_accept && (run || rx_restart_bit);

  always @* begin : p_track
    integer k;
    newest_d       = newest_q;
    known_d        = known_q;
    restarting_d   = restarting_q;
    hold_d         = hold_q;
    silent_d       = silent_q;
    lost_d         = lost_q;
    unsync_d       = {RSF_NUM_EP{1'b0}};
    forget_d       = {RSF_NUM_EP{1'b0}};
    peer_rx_mask_d = peer_rx_mask_q;
    for (k = 0; k < RSF_NUM_EP; k = k + 1) begin
      if (hold_tick && (hold_q[k*4+:4] != HoldTicks)) begin
        hold_d[k*4+:4] = hold_q[k*4+:4] + 1'b1;
      end
      if (refresh_tick && (silent_q[k*3+:3] != LostTicks)) begin
        silent_d[k*3+:3] = silent_q[k*3+:3] + 1'b1;
      end
      // A peer silent for six refresh ticks is lost, and its windows
      // and flows are unsynced once.
      if (run && peer_enabled[k] && !lost_q[k] && (silent_q[k*3+:3] == LostTicks)) begin
        lost_d[k]   = 1'b1;
        unsync_d[k] = 1'b1;
      end
      if (!peer_enabled[k]) begin
        lost_d[k] = 1'b0;
        silent_d[k*3+:3] = 3'd0;
      end
    end
    if (rx_accept && (rx_restart_bit != restarting_q[spr_ctl_rx_src])) begin
      hold_d[spr_ctl_rx_src*4+:4] = 4'd0;
    end
    if (rx_accept) begin
      known_d[spr_ctl_rx_src] = 1'b1;
      restarting_d[spr_ctl_rx_src] = rx_restart_bit;
      newest_d[spr_ctl_rx_src*RSF_SEQ_W+:RSF_SEQ_W] = spr_ctl_rx_seq;
      silent_d[spr_ctl_rx_src*3+:3] = 3'd0;
      lost_d[spr_ctl_rx_src] = 1'b0;
      peer_rx_mask_d[spr_ctl_rx_src*4+:4] = rx_restart_bit ? 4'hF :
          spr_ctl_rx_payload[RSF_CTL_RXMASK_LO+:RSF_NUM_PLANES];
    end
    if (rx_accept && rx_restart_bit && rx_first_restart) begin
      unsync_d[spr_ctl_rx_src] = 1'b1;
      forget_d[spr_ctl_rx_src] = 1'b1;
    end
    if (clear) begin
      known_d        = {RSF_NUM_EP{1'b0}};
      restarting_d   = {RSF_NUM_EP{1'b0}};
      silent_d       = {(3 * RSF_NUM_EP) {1'b0}};
      lost_d         = {RSF_NUM_EP{1'b0}};
      unsync_d       = {RSF_NUM_EP{1'b0}};
      forget_d       = {RSF_NUM_EP{1'b0}};
      peer_rx_mask_d = {(4 * RSF_NUM_EP) {1'b1}};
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
      .err  (reg_err[1])
  );

  rsf_preg #(
      .WIDTH      (9 * RSF_NUM_EP),
      .RESET_VALUE({{(5 * RSF_NUM_EP) {1'b0}}, {RSF_NUM_EP{HoldTicks}}})
  ) u_peer (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({known_d, restarting_d, silent_d, hold_d}),
      .q    ({known_q, restarting_q, silent_q, hold_q}),
      .err  (reg_err[2])
  );

  rsf_preg #(
      .WIDTH      (7 * RSF_NUM_EP),
      .RESET_VALUE({{(4 * RSF_NUM_EP) {1'b1}}, {(3 * RSF_NUM_EP) {1'b0}}})
  ) u_lost (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({peer_rx_mask_d, lost_d, unsync_d, forget_d}),
      .q    ({peer_rx_mask_q, lost_q, unsync_q, forget_q}),
      .err  (reg_err[3])
  );

  // Mask epoch of the newest cell accepted from each peer, sent back to it
  always @* begin
    echo_epoch_d = echo_epoch_q;
    if (rx_accept) begin
      echo_epoch_d[spr_ctl_rx_src*RSF_EPOCH_W+:RSF_EPOCH_W] =
          spr_ctl_rx_payload[RSF_CTL_MASK_EPOCH_LO+:RSF_EPOCH_W];
    end
    if (clear) begin
      echo_epoch_d = {(RSF_EPOCH_W * RSF_NUM_EP) {1'b0}};
    end
  end

  rsf_preg #(
      .WIDTH(RSF_EPOCH_W * RSF_NUM_EP)
  ) u_echo (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (echo_epoch_d),
      .q    (echo_epoch_q),
      .err  (reg_err[8])
  );

  // The echo is valid once we have accepted a control cell from the peer
  // since reset or the last enable, which is what the known flag of the
  // sequence check records. Until then the echo holds its reset value and
  // must open nothing at the peer.
  assign echo_valid_q = known_q;

  // A peer we stop serving is never lost here, but it may count us lost
  // while we are silent toward it. So our flows toward it are unsynced once
  // when it stops being enabled, and each one syncs again before its next
  // packet. Our windows for it stay as they are.
  assign stopped_d = clear ? {RSF_NUM_EP{1'b0}} : (enabled_q & ~peer_enabled);

  rsf_preg #(
      .WIDTH(2 * RSF_NUM_EP)
  ) u_enabled (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({clear ? {RSF_NUM_EP{1'b0}} : peer_enabled, stopped_d}),
      .q    ({enabled_q, stopped_q}),
      .err  (reg_err[9])
  );

  assign crd_peer_lost    = lost_q;
  assign unsync_mask      = unsync_q;
  assign flow_unsync_mask = unsync_q | stopped_q;
  assign forget_mask      = forget_q;

  rsf_preg #(
      .WIDTH(2)
  ) u_events (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({stale_d, rx_accept && rx_restart_bit && rx_first_restart}),
      .q    ({stale_evt, restart_evt}),
      .err  (reg_err[4])
  );

  // A peer that validly echoes our current mask epoch has accepted a cell of
  // ours whose transmit mask covers every plane that was active here since
  // then. A plane gained in this very cycle is left out, since that cell may
  // not have carried it.
  assign rx_echo_match = spr_ctl_rx_payload[RSF_CTL_ECHO_VALID] &&
                         (spr_ctl_rx_payload[RSF_CTL_ECHO_EPOCH_LO+:RSF_EPOCH_W] == mask_epoch);

  // Peer masks of every accepted cell. Source and masks are zeroed between
  // cells because the idle receive fields are unknown and would load X into
  // the parity.
  assign upd_d = rx_accept ? {
    1'b1,
    rx_restart_bit,
    rx_echo_match,
    spr_ctl_rx_src,
    rx_echo_match ? open_planes : {RSF_NUM_PLANES{1'b0}},
    rx_restart_bit ? 4'hF : spr_ctl_rx_payload[RSF_CTL_RXMASK_LO+:RSF_NUM_PLANES],
    rx_restart_bit ? 4'hF : spr_ctl_rx_payload[RSF_CTL_TXMASK_LO+:RSF_NUM_PLANES]
  } : {UpdW{1'b0}};

  rsf_preg #(
      .WIDTH(UpdW)
  ) u_upd (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (upd_d),
      .q    (upd_q),
      .err  (reg_err[5])
  );

  assign crd_peer_upd_valid = upd_q[UpdW-1];
  assign crd_peer_upd_restart = upd_q[UpdW-2];
  assign crd_peer_upd_echoed = upd_q[UpdW-3];
  assign crd_peer_upd_peer = upd_q[3*RSF_NUM_PLANES+:RSF_EP_W];
  assign crd_peer_upd_open = upd_q[2*RSF_NUM_PLANES+:RSF_NUM_PLANES];
  assign crd_peer_upd_rx_mask = upd_q[RSF_NUM_PLANES+:RSF_NUM_PLANES];
  assign crd_peer_upd_tx_mask = upd_q[0+:RSF_NUM_PLANES];

  // lanes of accepted cells wait for both pipelines
  generate
    for (c = 0; c < RSF_NUM_CLASSES; c = c + 1) begin : g_rx_lane
      localparam integer Base = c * RSF_CTL_LANE_W;

      assign entry_in[RSF_EP_W+c*GntW+:GntW] = {
        spr_ctl_rx_payload[Base+RSF_CTL_GNT_VALID],
        spr_ctl_rx_payload[Base+RSF_CTL_GNT_RESYNC],
        spr_ctl_rx_payload[Base+RSF_CTL_GNT_EPOCH_LO+:RSF_EPOCH_W],
        spr_ctl_rx_payload[Base+RSF_CTL_GNT_LIMIT_LO+:RSF_SEQ_W]
      };
      assign entry_in[RSF_EP_W+RSF_NUM_CLASSES*GntW+c*ReqW+:ReqW] = {
        spr_ctl_rx_payload[Base+RSF_CTL_REQ_VALID],
        spr_ctl_rx_payload[Base+RSF_CTL_REQ_SYNC],
        spr_ctl_rx_payload[Base+RSF_CTL_REQ_EPOCH_LO+:RSF_EPOCH_W],
        spr_ctl_rx_payload[Base+RSF_CTL_REQ_BACKLOG_LO+:RSF_SEQ_W],
        spr_ctl_rx_payload[Base+RSF_CTL_REQ_NEXT_LO+:RSF_SEQ_W],
        spr_ctl_rx_payload[Base+RSF_CTL_REQ_END_LO+:RSF_SEQ_W]
      };
    end
  endgenerate

  assign entry_in[RSF_EP_W-1:0] = spr_ctl_rx_src;

  rsf_fifo #(
      .WIDTH(EntryW),
      .DEPTH(4),
      .CNT_W(3)
  ) u_entries (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .push (rx_accept && !rx_restart_bit),
      .wdata(entry_in),
      .pop  (entry_pop),
      .rdata(entry_head),
      .full (entry_full),
      .empty(entry_empty),
      .count(unused_entry_count),
      .err  (reg_err[6])
  );

  assign rx_overflow = rx_accept && !rx_restart_bit && entry_full;

  assign role_done_d = entry_pop ? 2'b00 : (role_done_q | {dst_lane_done, src_lane_done});
  assign entry_pop = !entry_empty && (role_done_q[0] || src_lane_done) &&
                     (role_done_q[1] || dst_lane_done);

  rsf_preg #(
      .WIDTH(2)
  ) u_role_done (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (role_done_d),
      .q    (role_done_q),
      .err  (reg_err[7])
  );

  assign lane_peer = entry_head[RSF_EP_W-1:0];
  assign src_lane_valid = !entry_empty && !role_done_q[0];
  assign dst_lane_valid = !entry_empty && !role_done_q[1];
  assign src_lane_bits = entry_head[RSF_EP_W+:RSF_NUM_CLASSES*GntW];
  assign dst_lane_bits = entry_head[RSF_EP_W+RSF_NUM_CLASSES*GntW+:RSF_NUM_CLASSES*ReqW];

  assign unused_quiet_low = csr_quiet[3:0];
  assign parity_err = |reg_err;
  assign tvec_err = stale_cmp_err;

endmodule
