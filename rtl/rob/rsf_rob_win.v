// Resequencing window state of one (source, class) flow.
// The window keeps expected, freed, the presence bits of the 64 sequence
// numbers after expected, a gap wait counter and a stale count. The stale
// count holds the sequence numbers that were released or skipped before the
// last sync and not yet given back by rsf_rsm, so that their frees do not
// advance the new freed.
module rsf_rob_win (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        lat,
    input  wire        sync,
    input  wire [11:0] sync_seq,
    input  wire        release_cell,
    input  wire        skip,
    input  wire [11:0] skip_count,
    input  wire [ 6:0] free_count,
    input  wire        set_valid,
    input  wire [ 5:0] set_bit,
    input  wire        clear_valid,
    input  wire [ 5:0] clear_bit,
    input  wire        visit,
    input  wire        waiting,
    output wire [11:0] expected,
    output wire [11:0] freed,
    output wire [63:0] present,
    output wire [10:0] wait_count,
    output wire        err
);

  // Shared constants, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer OffsetW = 6;
  localparam integer StaleW = 10;
  localparam integer WaitW = 11;
  localparam integer FreeW = 7;
  localparam [WaitW-1:0] WaitMax = {WaitW{1'b1}};

  wire [ RSF_SEQ_W-1:0] expected_q;
  reg  [ RSF_SEQ_W-1:0] expected_d;
  wire [ RSF_SEQ_W-1:0] freed_q;
  reg  [ RSF_SEQ_W-1:0] freed_d;
  wire [    StaleW-1:0] stale_q;
  reg  [    StaleW-1:0] stale_d;
  wire [RSF_WINDOW-1:0] present_q;
  reg  [RSF_WINDOW-1:0] present_d;
  wire [     WaitW-1:0] wait_q;
  reg  [     WaitW-1:0] wait_d;
  reg  [    StaleW-1:0] outstanding;
  reg  [     FreeW-1:0] stale_use;
  reg  [     FreeW-1:0] fresh_free;
  reg  [RSF_WINDOW-1:0] set_mask;
  reg  [RSF_WINDOW-1:0] clear_mask;
  wire [           4:0] reg_err;

  always @* begin
    // presence
    set_mask   = {RSF_WINDOW{1'b0}};
    clear_mask = {RSF_WINDOW{1'b0}};
    if (set_valid) begin
      set_mask[set_bit] = 1'b1;
    end
    if (release_cell) begin
      clear_mask[expected_q[OffsetW-1:0]] = 1'b1;
    end
    if (clear_valid) begin
      clear_mask[clear_bit] = 1'b1;
    end
    present_d = (present_q & ~clear_mask) | set_mask;

    // frees of cells released before a sync go to the stale count first
    if ({{(StaleW - FreeW) {1'b0}}, free_count} > stale_q) begin
      stale_use = stale_q[FreeW-1:0];
    end else begin
      stale_use = free_count;
    end
    fresh_free  = free_count - stale_use;
    outstanding = {{(StaleW - OffsetW - 1) {1'b0}}, expected_q[OffsetW:0] - freed_q[OffsetW:0]};

    expected_d  = expected_q;
    freed_d     = freed_q + {{(RSF_SEQ_W - FreeW) {1'b0}}, fresh_free};
    stale_d     = stale_q - {{(StaleW - FreeW) {1'b0}}, stale_use};
    if (sync) begin
      expected_d = sync_seq;
      freed_d    = sync_seq;
      stale_d    = stale_q + outstanding - {{(StaleW - FreeW) {1'b0}}, free_count};
    end else if (skip) begin
      expected_d = expected_q + skip_count;
    end else if (release_cell) begin
      expected_d = expected_q + 1'b1;
    end

    // gap wait, counted in scanner visits
    wait_d = wait_q;
    if (sync || skip || release_cell) begin
      wait_d = {WaitW{1'b0}};
    end else if (visit) begin
      if (!waiting) begin
        wait_d = {WaitW{1'b0}};
      end else if (wait_q != WaitMax) begin
        wait_d = wait_q + 1'b1;
      end
    end
  end

  rsf_preg #(
      .WIDTH(RSF_SEQ_W)
  ) u_expected (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (expected_d),
      .q    (expected_q),
      .err  (reg_err[0])
  );

  rsf_preg #(
      .WIDTH(RSF_SEQ_W)
  ) u_freed (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (freed_d),
      .q    (freed_q),
      .err  (reg_err[1])
  );

  rsf_preg #(
      .WIDTH(StaleW)
  ) u_stale (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (stale_d),
      .q    (stale_q),
      .err  (reg_err[2])
  );

  rsf_preg #(
      .WIDTH(RSF_WINDOW)
  ) u_present (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (present_d),
      .q    (present_q),
      .err  (reg_err[3])
  );

  rsf_preg #(
      .WIDTH(WaitW)
  ) u_wait (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (wait_d),
      .q    (wait_q),
      .err  (reg_err[4])
  );

  assign expected   = expected_q;
  assign freed      = freed_q;
  assign present    = present_q;
  assign wait_count = wait_q;
  assign err        = |reg_err;

endmodule
