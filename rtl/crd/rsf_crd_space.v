// Credit space of the destination side. The reserved sum changes only in
// the compute stage of the window pipeline. A sync moves the window's old
// reservation into the hold register, which stays charged until rob answers,
// and from then on rob_drain_cells covers what rob still holds.
module rsf_crd_space (
    clk,
    rst_n,
    lat,
    clear,
    csr_sched_part,
    rob_drain_cells,
    rob_sync_ack_valid,
    res_add,
    res_release,
    sync_start,
    sync_win,
    sync_held,
    sync_seq,
    sync_epoch,
    room,
    sync_busy,
    reserved_q,
    crd_sync_valid,
    crd_sync_win,
    crd_sync_seq,
    crd_sync_epoch,
    parity_err
);

  // The shared include files hold constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ResW = 10;
  localparam integer HoldW = 1 + RSF_WIN_W + ResW;
  localparam integer SyncW = 1 + RSF_WIN_W + RSF_SEQ_W + RSF_EPOCH_W;

  input wire clk;
  input wire rst_n;
  input wire lat;
  input wire clear;
  input wire [RSF_PART_W-1:0] csr_sched_part;
  input wire [RSF_HELD_W-1:0] rob_drain_cells;
  input wire rob_sync_ack_valid;
  input wire [ResW-1:0] res_add;
  input wire [ResW-1:0] res_release;
  input wire sync_start;
  input wire [RSF_WIN_W-1:0] sync_win;
  input wire [ResW-1:0] sync_held;
  input wire [RSF_SEQ_W-1:0] sync_seq;
  input wire [RSF_EPOCH_W-1:0] sync_epoch;
  output wire [ResW-1:0] room;
  output wire sync_busy;
  output wire [ResW-1:0] reserved_q;
  output wire crd_sync_valid;
  output wire [RSF_WIN_W-1:0] crd_sync_win;
  output wire [RSF_SEQ_W-1:0] crd_sync_seq;
  output wire [RSF_EPOCH_W-1:0] crd_sync_epoch;
  output wire parity_err;

  wire [      ResW-1:0] reserved_d;
  wire [        ResW:0] used;
  wire [        ResW:0] space;
  wire [     HoldW-1:0] hold_q;
  reg  [     HoldW-1:0] hold_d;
  wire [     SyncW-1:0] sync_out_q;
  wire                  ack_q;
  wire [RSF_HELD_W-1:0] drain_q;
  wire [           3:0] reg_err;

  assign reserved_d = reserved_q + res_add - res_release;

  rsf_preg #(
      .WIDTH(ResW)
  ) u_reserved (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (reserved_d),
      .q    (reserved_q),
      .err  (reg_err[0])
  );

  // The answer and the draining count of rob are taken into a flop first,
  // because the credit space feeds the grant decision late in s2. Both lag
  // by the same cycle, so the hold is released only once the drain count
  // that replaces it is in.
  rsf_preg #(
      .WIDTH(1 + RSF_HELD_W)
  ) u_rob (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({rob_sync_ack_valid, rob_drain_cells}),
      .q    ({ack_q, drain_q}),
      .err  (reg_err[3])
  );

  // hold of the window under sync: {busy, window, cells}
  always @* begin
    hold_d = hold_q;
    if (ack_q) begin
      hold_d = {HoldW{1'b0}};
    end
    if (sync_start) begin
      hold_d = {1'b1, sync_win, sync_held};
    end
    if (clear) begin
      hold_d = {HoldW{1'b0}};
    end
  end

  rsf_preg #(
      .WIDTH(HoldW)
  ) u_sync_hold (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (hold_d),
      .q    (hold_q),
      .err  (reg_err[1])
  );

  assign sync_busy = hold_q[HoldW-1];

  assign used = {1'b0, reserved_q} + (sync_busy ? {1'b0, hold_q[ResW-1:0]} : {(ResW + 1) {1'b0}}) +
                {{(ResW + 1 - RSF_HELD_W) {1'b0}}, drain_q};
  assign space = RSF_ROB_CELLS[ResW:0] - {{(ResW + 1 - RSF_PART_W) {1'b0}}, csr_sched_part};
  assign room = (space > used) ? space[ResW-1:0] - used[ResW-1:0] : {ResW{1'b0}};

  // sync toward rob
  rsf_preg #(
      .WIDTH(SyncW)
  ) u_sync_out (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({sync_start, sync_win, sync_seq, sync_epoch}),
      .q    (sync_out_q),
      .err  (reg_err[2])
  );

  assign crd_sync_valid = sync_out_q[SyncW-1];
  assign crd_sync_win   = sync_out_q[RSF_SEQ_W+RSF_EPOCH_W+:RSF_WIN_W];
  assign crd_sync_seq   = sync_out_q[RSF_EPOCH_W+:RSF_SEQ_W];
  assign crd_sync_epoch = sync_out_q[RSF_EPOCH_W-1:0];
  assign parity_err     = |reg_err;

endmodule
