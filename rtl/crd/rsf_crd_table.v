// Request stages and word table of one credit pipeline. A request
// {valid, op, index, argument} is registered in s0 while its word is read,
// the word is checked and registered in s1, and in s2 the newest of the
// three words still on their way into the RAM replaces it when the index
// matches. The new word is encoded and written in s3. The word is made of
// quarters of QUARTER_W bits, and a quarter wider than one SECDED codeword
// is cut into parts of LOW_W bits. Every part has its own RAM, and the RAMs
// share the address.
module rsf_crd_table #(
    parameter integer IDX_W = 6,
    parameter integer ARG_W = 41,
    parameter integer WORD_W = 48,
    parameter integer LOW_W = 48,
    parameter integer QUARTER_W = WORD_W,
    parameter integer SIDE_W = 1
) (
    clk,
    rst_n,
    lat,
    req_d,
    idle,
    init_scan,
    s0_q,
    s1_q,
    s2_q,
    refresh_turn,
    refresh_idx,
    cur_word,
    wr_en,
    wr_word,
    side_d,
    side_q,
    s3_q,
    ram_double,
    ecc_q,
    parity_err
);

  localparam integer Depth = 1 << IDX_W;
  localparam integer QuarterParts = (QUARTER_W + LOW_W - 1) / LOW_W;
  localparam integer Parts = (WORD_W / QUARTER_W) * QuarterParts;
  localparam integer HistW = 1 + IDX_W + WORD_W;
  localparam integer ReqW = 1 + 3 + IDX_W + ARG_W;

  // op 0 writes a zero word during the scan after reset
  localparam [2:0] OpInit = 3'd0;

  input wire clk;
  input wire rst_n;
  input wire lat;
  input wire [ReqW-1:0] req_d;
  input wire idle;
  input wire init_scan;
  output wire [ReqW-1:0] s0_q;
  output wire [ReqW-1:0] s1_q;
  output wire [ReqW-1:0] s2_q;
  output wire refresh_turn;
  output wire [IDX_W-1:0] refresh_idx;
  output reg [WORD_W-1:0] cur_word;
  input wire wr_en;
  input wire [WORD_W-1:0] wr_word;
  input wire [SIDE_W-1:0] side_d;
  output wire [SIDE_W-1:0] side_q;
  output wire [HistW-1:0] s3_q;
  output wire [1:0] ram_double;
  output wire [1:0] ecc_q;
  output wire parity_err;

  wire [ LOW_W+7:0] low_raw;
  wire [      63:0] low_fixed;
  wire [WORD_W-1:0] fixed_word;
  wire [ Parts-1:0] part_single;
  wire [ Parts-1:0] part_double;
  wire [WORD_W-1:0] word_q;
  wire [ HistW-1:0] w1_q;

  // The index and write bit of the oldest word are read only by the
  // testbenches.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ HistW-1:0] w2_q;
  /* verilator lint_on UNUSEDSIGNAL */

  wire              s3_write;
  wire [ IDX_W-1:0] s3_idx;
  wire [WORD_W-1:0] s3_word;
  wire [       7:0] low_check;
  wire [ IDX_W+1:0] refresh_q;
  wire              rd_en;
  wire [ IDX_W-1:0] rd_idx;
  wire              check;
  wire              zero;
  wire [ IDX_W-1:0] cur_idx;
  wire [ IDX_W-1:0] s1_idx;
  wire [       2:0] fwd_d;
  wire [       2:0] fwd_q;
  wire [       6:0] reg_err;

  // Outputs of shared primitives we do not need here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63-LOW_W:0] unused_low_pad;
  wire [ LOW_W+7:0] unused_low_b;
  /* verilator lint_on UNUSEDSIGNAL */

  // The refresh takes every fourth idle cycle, because the checked
  // comparators run their test vectors in the empty ones.
  rsf_preg #(
      .WIDTH(IDX_W + 2)
  ) u_refresh (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (idle),
      .d    (refresh_q + 1'b1),
      .q    (refresh_q),
      .err  (reg_err[3])
  );

  assign refresh_turn = (refresh_q[1:0] == 2'b11);
  assign refresh_idx  = refresh_q[IDX_W+1:2];

  // request stages
  rsf_preg #(
      .WIDTH(3 * ReqW)
  ) u_stage (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({req_d, s0_q, s1_q}),
      .q    ({s0_q, s1_q, s2_q}),
      .err  (reg_err[4])
  );

  assign rd_en = s0_q[ReqW-1];
  assign rd_idx = s0_q[ARG_W+:IDX_W];
  assign cur_idx = s2_q[ARG_W+:IDX_W];
  assign zero = (s2_q[ReqW-2-:3] == OpInit);

  // Words are not checked until the scan after reset has written them all.
  assign check = s1_q[ReqW-1] && (s1_q[ReqW-2-:3] != OpInit) && !init_scan;

  rsf_ram_2p #(
      .DEPTH (Depth),
      .WIDTH (LOW_W + 8),
      .ADDR_W(IDX_W)
  ) u_low (
      .clk    (clk),
      .rst_n  (rst_n),
      .a_en   (rd_en),
      .a_we   (1'b0),
      .a_addr (rd_idx),
      .a_wdata({(LOW_W + 8) {1'b0}}),
      .a_rdata(low_raw),
      .b_en   (s3_write),
      .b_we   (1'b1),
      .b_addr (s3_idx),
      .b_wdata({low_check, s3_word[LOW_W-1:0]}),
      .b_rdata(unused_low_b)
  );

  // The check is decoded straight from the RAM output into the flag flops.
  rsf_secded_dec u_low_dec (
      .data      ({{(64 - LOW_W) {1'b0}}, low_raw[LOW_W-1:0]}),
      .check     (low_raw[LOW_W+:8]),
      .data_out  (low_fixed),
      .err_single(part_single[0]),
      .err_double(part_double[0])
  );

  rsf_secded_enc u_low_enc (
      .data ({{(64 - LOW_W) {1'b0}}, s3_word[LOW_W-1:0]}),
      .lat  (lat),
      .check(low_check)
  );

  assign unused_low_pad = low_fixed[63:LOW_W];

  assign fixed_word[LOW_W-1:0] = low_fixed[LOW_W-1:0];

  // parts above the first, the last of a quarter may be narrower
  genvar k;
  generate
    for (k = 1; k < Parts; k = k + 1) begin : g_high
      localparam integer QuarterLo = (k / QuarterParts) * QUARTER_W;
      localparam integer Offset = (k % QuarterParts) * LOW_W;
      localparam integer PartLo = QuarterLo + Offset;
      localparam integer PartW = (QUARTER_W - Offset < LOW_W) ? QUARTER_W - Offset : LOW_W;

      wire [ PartW+7:0] high_raw;
      wire [      63:0] high_fixed;
      wire [       7:0] high_check;

      /* verilator lint_off UNUSEDSIGNAL */
      wire [63-PartW:0] unused_high_pad;
      wire [ PartW+7:0] unused_high_b;
      /* verilator lint_on UNUSEDSIGNAL */

      rsf_ram_2p #(
          .DEPTH (Depth),
          .WIDTH (PartW + 8),
          .ADDR_W(IDX_W)
      ) u_high (
          .clk    (clk),
          .rst_n  (rst_n),
          .a_en   (rd_en),
          .a_we   (1'b0),
          .a_addr (rd_idx),
          .a_wdata({(PartW + 8) {1'b0}}),
          .a_rdata(high_raw),
          .b_en   (s3_write),
          .b_we   (1'b1),
          .b_addr (s3_idx),
          .b_wdata({high_check, s3_word[PartLo+:PartW]}),
          .b_rdata(unused_high_b)
      );

      rsf_secded_dec u_high_dec (
          .data      ({{(64 - PartW) {1'b0}}, high_raw[PartW-1:0]}),
          .check     (high_raw[PartW+:8]),
          .data_out  (high_fixed),
          .err_single(part_single[k]),
          .err_double(part_double[k])
      );

      rsf_secded_enc u_high_enc (
          .data ({{(64 - PartW) {1'b0}}, s3_word[PartLo+:PartW]}),
          .lat  (lat),
          .check(high_check)
      );

      assign unused_high_pad = high_fixed[63:PartW];
      assign fixed_word[PartLo+:PartW] = high_fixed[PartW-1:0];
    end
  endgenerate

  // flags of the first part and of all others
  assign ram_double = {|(part_double >> 1), part_double[0]};

  // The word is zeroed when it is not checked because words not yet written
  // by the scan after reset read as X and would load it into the parity.
  rsf_preg #(
      .WIDTH(WORD_W)
  ) u_word (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (check ? fixed_word : {WORD_W{1'b0}}),
      .q    (word_q),
      .err  (reg_err[0])
  );

  rsf_preg #(
      .WIDTH(2)
  ) u_ecc (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({check && (|part_single), check && (|part_double)}),
      .q    (ecc_q),
      .err  (reg_err[1])
  );

  // The forwarding matches of the request entering s2 are taken in s1, one
  // cycle early, so that s2 only selects. The word in s2 moves to s3 and the
  // two written words move down by one in the same cycle.
  assign s1_idx = s1_q[ARG_W+:IDX_W];
  assign fwd_d = {
    s2_q[ReqW-1] && (cur_idx == s1_idx),
    s3_write && (s3_idx == s1_idx),
    w1_q[HistW-1] && (w1_q[WORD_W+:IDX_W] == s1_idx)
  };

  rsf_preg #(
      .WIDTH(3)
  ) u_fwd (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (fwd_d),
      .q    (fwd_q),
      .err  (reg_err[5])
  );

  // forwarding, newest first
  always @* begin
    if (zero) begin
      cur_word = {WORD_W{1'b0}};
    end else if (fwd_q[2] && s3_write) begin
      cur_word = s3_word;
    end else if (fwd_q[1]) begin
      cur_word = w1_q[WORD_W-1:0];
    end else if (fwd_q[0]) begin
      cur_word = w2_q[WORD_W-1:0];
    end else begin
      cur_word = word_q;
    end
  end

  // write-back stage, with its parity apart from the two words already
  // written because its next value comes late in the cycle
  rsf_preg #(
      .WIDTH(HistW + SIDE_W)
  ) u_s3 (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({side_d, wr_en, cur_idx, wr_word}),
      .q    ({side_q, s3_q}),
      .err  (reg_err[6])
  );

  rsf_preg #(
      .WIDTH(2 * HistW)
  ) u_hist (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({s3_q, w1_q}),
      .q    ({w1_q, w2_q}),
      .err  (reg_err[2])
  );

  assign s3_write   = s3_q[HistW-1];
  assign s3_idx     = s3_q[WORD_W+:IDX_W];
  assign s3_word    = s3_q[WORD_W-1:0];
  assign parity_err = |reg_err;

endmodule
