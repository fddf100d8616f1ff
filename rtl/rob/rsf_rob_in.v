// Input stage of the resequencer and the held sync request.
// Ready comes from flops only, so a cell is taken into an empty stage and
// x0 idles for a cycle after each cell. To keep a credit cell at four
// cycles, it asks the window pipeline in the cycle it is taken, straight
// from the output registers of rsf_spr. A sync that is waiting or arriving
// goes first, and the cell then asks again from x0.
module rsf_rob_in (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         lat,
    input  wire         csr_enable,
    input  wire         spr_rx_valid,
    input  wire [  1:0] spr_rx_plane,
    input  wire [ 63:0] spr_rx_hdr,
    input  wire [511:0] spr_rx_data,
    output wire         rob_rx_ready,
    input  wire         crd_sync_valid,
    input  wire [  5:0] crd_sync_win,
    input  wire [ 11:0] crd_sync_seq,
    input  wire [  2:0] crd_sync_epoch,
    input  wire         sync_take,
    input  wire         flush_done,
    input  wire         alloc_any,
    input  wire         arr_take,
    input  wire         s3_arr,
    input  wire [  3:0] s3_arr_result,
    input  wire         x0_done,
    output wire         x0_valid,
    output reg  [ 63:0] x0_hdr,
    output reg  [511:0] x0_data,
    output reg  [  1:0] x0_plane,
    output wire [  5:0] x0_win,
    output wire [ 11:0] x0_seq,
    output wire [ 23:0] x0_ts,
    output wire         x0_sched,
    output wire         arr_valid,
    output wire [  5:0] arr_win,
    output wire [ 11:0] arr_seq,
    output wire [ 23:0] arr_ts,
    output wire         sync_pend_q,
    output wire [  5:0] sync_win_q,
    output wire [ 11:0] sync_seq_q,
    output wire [  2:0] sync_epoch_q,
    output wire         sync_active_q,
    output wire [  2:0] err
);

  // Shared constants, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  `include "rsf_cell.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire                 x0_issued;
  wire                 x0_blocked;
  wire                 rx_take;
  wire [RSF_WIN_W-1:0] rx_win;
  wire                 rx_arr;

  // take and early ask
  assign rx_take = spr_rx_valid & rob_rx_ready;
  assign rob_rx_ready = csr_enable & ~x0_valid;
  assign rx_win = spr_rx_hdr[RSF_HDR_SRC_HI:RSF_HDR_CLASS_LO];
  assign rx_arr       = rx_take & (spr_rx_hdr[RSF_HDR_KIND_HI:RSF_HDR_KIND_LO] != RSF_KIND_SCHED) &
                        ~crd_sync_valid & ~sync_pend_q & ~(sync_active_q & (sync_win_q == rx_win)) &
                        alloc_any;

  always @(posedge clk) begin
    if (rx_take) begin
      x0_hdr   <= spr_rx_hdr;
      x0_data  <= spr_rx_data;
      x0_plane <= spr_rx_plane;
    end
  end

  assign x0_win = x0_hdr[RSF_HDR_SRC_HI:RSF_HDR_CLASS_LO];
  assign x0_seq = x0_hdr[RSF_HDR_SEQ_HI:RSF_HDR_SEQ_LO];
  assign x0_ts = x0_hdr[RSF_HDR_TS_HI:RSF_HDR_TS_LO];
  assign x0_sched = x0_hdr[RSF_HDR_KIND_HI:RSF_HDR_KIND_LO] == RSF_KIND_SCHED;

  // A cell of a window under sync waits until the flush has read the old entries
  assign x0_blocked = sync_active_q & (sync_win_q == x0_win);
  assign arr_valid = (x0_valid & ~x0_sched & ~x0_issued & ~x0_blocked & alloc_any) | rx_arr;
  assign arr_win = x0_valid ? x0_win : rx_win;
  assign arr_seq = x0_valid ? x0_seq : spr_rx_hdr[RSF_HDR_SEQ_HI:RSF_HDR_SEQ_LO];
  assign arr_ts = x0_valid ? x0_ts : spr_rx_hdr[RSF_HDR_TS_HI:RSF_HDR_TS_LO];

  rsf_preg #(
      .WIDTH(2)
  ) u_x0 (
      .clk(clk),
      .rst_n(rst_n),
      .lat(lat),
      .en(1'b1),
      .d({
        rx_take | (x0_valid & ~x0_done),
        (rx_take & arr_take) |
            (~rx_take & ~x0_done & (arr_take | (x0_issued & ~(s3_arr & ~(|s3_arr_result)))))
      }),
      .q({x0_valid, x0_issued}),
      .err(err[0])
  );

  // Sync request, held until the pipeline takes it
  rsf_preg #(
      .WIDTH(1 + RSF_WIN_W + RSF_SEQ_W + RSF_EPOCH_W)
  ) u_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (crd_sync_valid | sync_take),
      .d    ({crd_sync_valid, crd_sync_win, crd_sync_seq, crd_sync_epoch}),
      .q    ({sync_pend_q, sync_win_q, sync_seq_q, sync_epoch_q}),
      .err  (err[1])
  );

  rsf_preg #(
      .WIDTH(1)
  ) u_sync_active (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (sync_take | (sync_active_q & ~flush_done)),
      .q    (sync_active_q),
      .err  (err[2])
  );

endmodule
