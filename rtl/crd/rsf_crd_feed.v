// Request sources that both table pipelines share: the scan after reset or
// disable, the four entries of a peer to unsync, and the lanes of the queued
// control cell.
module rsf_crd_feed #(
    parameter integer LANE_W = 41
) (
    clk,
    rst_n,
    lat,
    clear,
    unsync_mask,
    forget_mask,
    lane_valid,
    lane_bits,
    take_scan,
    take_unsync,
    take_lane,
    scan_active,
    scan_init,
    scan_idx,
    unsync_active,
    unsync_idx,
    unsync_forget,
    lane_ready,
    lane_pick,
    lane_sel,
    lane_done,
    parity_err
);

  // The shared include files hold constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IdxW = RSF_EP_W + RSF_CLASS_W;

  input wire clk;
  input wire rst_n;
  input wire lat;
  input wire clear;
  input wire [RSF_NUM_EP-1:0] unsync_mask;
  input wire [RSF_NUM_EP-1:0] forget_mask;
  input wire lane_valid;
  input wire [RSF_NUM_CLASSES*LANE_W-1:0] lane_bits;
  input wire take_scan;
  input wire take_unsync;
  input wire take_lane;
  output wire scan_active;
  output wire scan_init;
  output wire [IdxW-1:0] scan_idx;
  output wire unsync_active;
  output wire [IdxW-1:0] unsync_idx;
  output wire unsync_forget;
  output wire lane_ready;
  output reg [RSF_CLASS_W-1:0] lane_pick;
  output wire [LANE_W-1:0] lane_sel;
  output wire lane_done;
  output wire parity_err;

  wire                       clear_q;
  wire [           IdxW+1:0] scan_q;
  reg  [           IdxW+1:0] scan_d;
  wire [           IdxW+1:0] unsync_q;
  reg  [           IdxW+1:0] unsync_d;
  wire [     RSF_NUM_EP-1:0] unsync_pend_q;
  reg  [     RSF_NUM_EP-1:0] unsync_pend_d;
  wire [     RSF_NUM_EP-1:0] forget_pend_q;
  reg  [     RSF_NUM_EP-1:0] forget_pend_d;
  reg  [       RSF_EP_W-1:0] unsync_pick;
  wire [RSF_NUM_CLASSES-1:0] lane_q;
  reg  [RSF_NUM_CLASSES-1:0] lane_d;
  reg  [RSF_NUM_CLASSES-1:0] lane_left;
  wire [                4:0] reg_err;

  // scan: {active, init, index}
  assign scan_active = scan_q[IdxW+1];
  assign scan_init = scan_q[IdxW];
  assign scan_idx = scan_q[IdxW-1:0];

  rsf_preg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_clear (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (clear),
      .q    (clear_q),
      .err  (reg_err[0])
  );

  always @* begin
    scan_d = scan_q;
    if (clear && !clear_q) begin
      scan_d = {1'b1, scan_init && scan_active, {IdxW{1'b0}}};
    end else if (take_scan) begin
      scan_d[IdxW-1:0] = scan_idx + 1'b1;
      if (scan_idx == {IdxW{1'b1}}) begin
        scan_d[IdxW+1:IdxW] = 2'b00;
      end
    end
  end

  rsf_preg #(
      .WIDTH      (IdxW + 2),
      .RESET_VALUE({2'b11, {IdxW{1'b0}}})
  ) u_scan (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (scan_d),
      .q    (scan_q),
      .err  (reg_err[1])
  );

  // Peers to unsync, lowest index first. A restart also makes the windows
  // forget their applied epoch, and it wins over a loss still waiting.
  always @* begin : p_unsync_pick
    integer k;
    unsync_pick = {RSF_EP_W{1'b0}};
    for (k = RSF_NUM_EP - 1; k >= 0; k = k - 1) begin
      if (unsync_pend_q[k]) begin
        unsync_pick = k[RSF_EP_W-1:0];
      end
    end
  end

  // unsync: {forget, active, index}
  always @* begin
    unsync_pend_d = unsync_pend_q;
    forget_pend_d = forget_pend_q;
    unsync_d = unsync_q;
    if (take_unsync) begin
      unsync_d[RSF_CLASS_W-1:0] = unsync_q[RSF_CLASS_W-1:0] + 1'b1;
      if (unsync_q[RSF_CLASS_W-1:0] == {RSF_CLASS_W{1'b1}}) begin
        unsync_d[IdxW+1:IdxW] = 2'b00;
      end
    end else if (!unsync_q[IdxW] && (|unsync_pend_q)) begin
      unsync_d = {forget_pend_q[unsync_pick], 1'b1, unsync_pick, {RSF_CLASS_W{1'b0}}};
      unsync_pend_d[unsync_pick] = 1'b0;
      forget_pend_d[unsync_pick] = 1'b0;
    end
    unsync_pend_d = unsync_pend_d | unsync_mask | forget_mask;
    forget_pend_d = forget_pend_d | forget_mask;
    if (clear) begin
      unsync_pend_d = {RSF_NUM_EP{1'b0}};
      forget_pend_d = {RSF_NUM_EP{1'b0}};
      unsync_d = {(IdxW + 2) {1'b0}};
    end
  end

  rsf_preg #(
      .WIDTH(RSF_NUM_EP + IdxW + 2)
  ) u_unsync (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({unsync_pend_d, unsync_d}),
      .q    ({unsync_pend_q, unsync_q}),
      .err  (reg_err[2])
  );

  rsf_preg #(
      .WIDTH(RSF_NUM_EP)
  ) u_forget (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (forget_pend_d),
      .q    (forget_pend_q),
      .err  (reg_err[4])
  );

  assign unsync_active = unsync_q[IdxW];
  assign unsync_idx = unsync_q[IdxW-1:0];
  assign unsync_forget = unsync_q[IdxW+1];

  // Lanes of the queued control cell not yet taken, lowest class first. The
  // last lane and the release of the cell go in the same cycle.
  always @* begin : p_lane_pick
    integer k;
    lane_pick = {RSF_CLASS_W{1'b0}};
    for (k = RSF_NUM_CLASSES - 1; k >= 0; k = k - 1) begin
      lane_left[k] = lane_valid && lane_bits[k*LANE_W+LANE_W-1] && !lane_q[k];
      if (lane_left[k]) begin
        lane_pick = k[RSF_CLASS_W-1:0];
      end
    end
  end

  assign lane_sel = lane_bits[lane_pick*LANE_W+:LANE_W];
  assign lane_ready = |lane_left;
  assign lane_done = lane_valid &&
      (!lane_ready || (take_lane && ((lane_left & (lane_left - 1'b1)) == {RSF_NUM_CLASSES{1'b0}})));

  always @* begin : p_lane
    integer k;
    lane_d = lane_q;
    for (k = 0; k < RSF_NUM_CLASSES; k = k + 1) begin
      if (take_lane && (lane_pick == k[RSF_CLASS_W-1:0])) begin
        lane_d[k] = 1'b1;
      end
    end
    if (lane_done) begin
      lane_d = {RSF_NUM_CLASSES{1'b0}};
    end
  end

  rsf_preg #(
      .WIDTH(RSF_NUM_CLASSES)
  ) u_lane (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (lane_d),
      .q    (lane_q),
      .err  (reg_err[3])
  );

  assign parity_err = |reg_err;

endmodule
