// Stage 1 of the resequencer's window pipeline.
// The window word and the copy of the credit unit's fields are read from
// their tables, and the writes a two-cycle-old read has missed are
// forwarded into them from the write history. The synced flags and the
// block of a window under sync or owed a flush descriptor are kept here too.
module rsf_rob_wread (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         lat,
    input  wire         crd_win_upd_valid,
    input  wire [  5:0] crd_win_upd_win,
    input  wire [ 11:0] crd_win_upd_limit,
    input  wire [ 11:0] crd_win_upd_src_next,
    input  wire         crd_win_upd_synced,
    input  wire         block_valid,
    input  wire [  5:0] block_win,
    input  wire [ 63:0] owed,
    input  wire         issue_any,
    input  wire [  5:0] issue_win,
    input  wire [  5:0] s1_win,
    input  wire         s2_valid,
    input  wire [  5:0] s2_win,
    input  wire         s3_valid,
    input  wire [  5:0] s3_win,
    input  wire [169:0] s3_state_q,
    output reg  [169:0] st,
    output reg  [ 23:0] cp,
    output wire         syn,
    output wire         block_q,
    output wire         ecc_single,
    output wire         ecc_double_q,
    output wire         err
);

  // Shared constants, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer StateW = 170;
  localparam integer CopyW = 24;

  wire [     StateW-1:0] state_rdata;
  wire                   state_single;
  wire                   state_known_unused;
  wire                   state_double_q;
  wire                   state_err;
  wire [      CopyW-1:0] copy_rdata;
  wire                   copy_single;
  wire                   copy_known_unused;
  wire                   copy_double_q;
  wire                   copy_err;
  wire [      CopyW-1:0] copy_wdata;
  wire                   copy_h1_valid;
  wire [  RSF_WIN_W-1:0] copy_h1_win;
  wire [      CopyW-1:0] copy_h1_data;
  wire [      CopyW-1:0] copy_h2_data;
  wire [     StateW-1:0] w4_state_q;
  wire [     StateW-1:0] w5_state_q;
  wire [    RSF_WIN_W:0] w4_ctl_q;
  wire [RSF_NUM_WIN-1:0] synced_q;
  reg  [RSF_NUM_WIN-1:0] synced_d;
  wire [            4:0] fwd_q;
  wire                   fwd_err;
  reg                    block_s1;
  wire                   block_err;
  wire [            2:0] ctl_err;

  // State table
  rsf_rob_tab #(
      .DATA_W(StateW),
      .ADDR_W(RSF_WIN_W)
  ) u_state (
      .clk          (clk),
      .rst_n        (rst_n),
      .lat          (lat),
      .read_en      (issue_any),
      .read_addr    (issue_win),
      .write_en     (s3_valid),
      .write_addr   (s3_win),
      .write_data   (s3_state_q),
      .clear_en     (1'b0),
      .clear_addr   ({RSF_WIN_W{1'b0}}),
      .read_data    (state_rdata),
      .read_known   (state_known_unused),
      .read_single  (state_single),
      .read_double_q(state_double_q),
      .err          (state_err)
  );

  // Credit copy, written straight from the window updates
  assign copy_wdata = {crd_win_upd_src_next, crd_win_upd_limit};

  rsf_rob_tab #(
      .DATA_W(CopyW),
      .ADDR_W(RSF_WIN_W)
  ) u_copy (
      .clk          (clk),
      .rst_n        (rst_n),
      .lat          (lat),
      .read_en      (issue_any),
      .read_addr    (issue_win),
      .write_en     (crd_win_upd_valid),
      .write_addr   (crd_win_upd_win),
      .write_data   (copy_wdata),
      .clear_en     (1'b0),
      .clear_addr   ({RSF_WIN_W{1'b0}}),
      .read_data    (copy_rdata),
      .read_known   (copy_known_unused),
      .read_single  (copy_single),
      .read_double_q(copy_double_q),
      .err          (copy_err)
  );

  // The last two updates, which a read two cycles old has not seen
  rsf_preg #(
      .WIDTH(1 + RSF_WIN_W + 2 * CopyW)
  ) u_copy_hist (
      .clk(clk),
      .rst_n(rst_n),
      .lat(lat),
      .en(1'b1),
      .d({copy_h1_data, crd_win_upd_valid, crd_win_upd_win, copy_wdata}),
      .q({copy_h2_data, copy_h1_valid, copy_h1_win, copy_h1_data}),
      .err(ctl_err[0])
  );

  always @* begin
    cp = copy_rdata;
    if (fwd_q[0]) begin
      cp = copy_h2_data;
    end
    if (fwd_q[1]) begin
      cp = copy_h1_data;
    end
  end

  always @* begin
    synced_d = synced_q;
    if (crd_win_upd_valid) begin
      synced_d[crd_win_upd_win] = crd_win_upd_synced;
    end
  end

  rsf_preg #(
      .WIDTH(RSF_NUM_WIN)
  ) u_synced (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (synced_d),
      .q    (synced_q),
      .err  (ctl_err[1])
  );

  // Forwarding from the three writes a two-cycle-old read has missed
  always @* begin
    st = state_rdata;
    if (fwd_q[2]) begin
      st = w5_state_q;
    end
    if (fwd_q[3]) begin
      st = w4_state_q;
    end
    if (fwd_q[4]) begin
      st = s3_state_q;
    end
  end

  // Which later stage holds the same window, worked out a cycle ahead so
  // the wide selects of stage 2 come straight from flops
  rsf_preg #(
      .WIDTH(5)
  ) u_fwd (
      .clk(clk),
      .rst_n(rst_n),
      .lat(lat),
      .en(1'b1),
      .d({
        s2_valid && s2_win == s1_win,
        s3_valid && s3_win == s1_win,
        w4_ctl_q == {1'b1, s1_win},
        crd_win_upd_valid && crd_win_upd_win == s1_win,
        copy_h1_valid && copy_h1_win == s1_win
      }),
      .q(fwd_q),
      .err(fwd_err)
  );

  // Windows under sync or owed a flush descriptor neither release nor skip.
  // Their releases would pass the flush descriptor in the queue.
  always @* begin
    block_s1 = (block_valid && block_win == s1_win) || owed[s1_win];
  end

  rsf_preg #(
      .WIDTH(1)
  ) u_block (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (block_s1),
      .q    (block_q),
      .err  (block_err)
  );


  // The two writes before the one in stage 3
  rsf_preg #(
      .WIDTH(1 + RSF_WIN_W + 2 * StateW)
  ) u_hist (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({w4_state_q, s3_valid, s3_win, s3_state_q}),
      .q    ({w5_state_q, w4_ctl_q, w4_state_q}),
      .err  (ctl_err[2])
  );

  assign syn          = synced_q[s2_win];
  assign ecc_single   = state_single | copy_single;
  assign ecc_double_q = state_double_q | copy_double_q;
  assign err          = (|ctl_err) | fwd_err | block_err | state_err | copy_err;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_wread = ^{state_known_unused, copy_known_unused};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
