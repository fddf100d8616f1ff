// Window table of the resequencer, one word per window in two-port RAM slices.
// The word is cut into codewords of up to 64 data bits, each with its own
// SECDED check byte. The raw RAM output is checked for an uncorrectable error
// straight into a flag flop and registered before it is corrected, so the
// corrected word appears in the second cycle after the read. A word that has
// never been written since reset reads as zero, so no init walk is needed.
module rsf_rob_tab #(
    parameter integer DATA_W = 24,
    parameter integer ADDR_W = 6,
    parameter integer DEPTH  = 64
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              lat,
    input  wire              read_en,
    input  wire [ADDR_W-1:0] read_addr,
    input  wire              write_en,
    input  wire [ADDR_W-1:0] write_addr,
    input  wire [DATA_W-1:0] write_data,
    output wire [DATA_W-1:0] read_data,
    output wire              read_single,
    output wire              read_double_q,
    output wire              err
);

  localparam integer Words = (DATA_W + 63) / 64;
  localparam integer PadW = Words * 64;
  localparam integer RawW = DATA_W + Words * 8;
  localparam integer SliceW = 32;
  localparam integer Slices = (RawW + SliceW - 1) / SliceW;
  localparam integer StoreW = Slices * SliceW;

  // Slices are 32 bits wide so that each one maps onto a 64 x 32 macro
  localparam integer SliceDepth = DEPTH;
  localparam integer SliceAw = ADDR_W;

  wire [   PadW-1:0] write_pad;
  wire [Words*8-1:0] write_check;
  wire [ StoreW-1:0] write_raw;
  wire [ StoreW-1:0] read_raw;
  reg  [   RawW-1:0] raw_q;
  wire [   PadW-1:0] raw_pad;
  wire [   PadW-1:0] late_pad;
  wire [   PadW-1:0] fixed_pad;
  wire [  Words-1:0] early_double;
  wire [  Words-1:0] late_single;
  wire [  Words-1:0] late_double;
  wire               read_s1_q;
  wire               known_s1_q;
  wire               known_s2_q;
  wire [  DEPTH-1:0] written_q;
  reg  [  DEPTH-1:0] written_d;
  wire               written_err;
  wire               double_d;
  wire               s1_err;
  wire               flag_err;

  assign write_pad = {{(PadW - DATA_W) {1'b0}}, write_data};
  assign raw_pad   = {{(PadW - DATA_W) {1'b0}}, read_raw[DATA_W-1:0]};
  assign late_pad  = {{(PadW - DATA_W) {1'b0}}, raw_q[DATA_W-1:0]};

  genvar k;
  generate
    for (k = 0; k < Words; k = k + 1) begin : g_word
      wire [63:0] early_fixed;
      wire        early_single;
      wire        early_dbl;
      wire        late_dbl;

      rsf_secded_enc u_enc (
          .data (write_pad[k*64+:64]),
          .lat  (lat),
          .check(write_check[k*8+:8])
      );

      // uncorrectable check on the raw macro output
      rsf_secded_dec u_early (
          .data      (raw_pad[k*64+:64]),
          .check     (read_raw[DATA_W+k*8+:8]),
          .data_out  (early_fixed),
          .err_single(early_single),
          .err_double(early_dbl)
      );

      rsf_secded_dec u_late (
          .data      (late_pad[k*64+:64]),
          .check     (raw_q[DATA_W+k*8+:8]),
          .data_out  (fixed_pad[k*64+:64]),
          .err_single(late_single[k]),
          .err_double(late_dbl)
      );

      // a correction into the padding means a multi-bit error
      if (k == Words - 1 && PadW > DATA_W) begin : g_pad
        assign early_double[k] = early_dbl | (|early_fixed[63:DATA_W-k*64]);
        assign late_double[k]  = late_dbl | (|fixed_pad[PadW-1:DATA_W]);
      end else begin : g_full
        assign early_double[k] = early_dbl;
        assign late_double[k]  = late_dbl;
      end

      // only the flag is taken from the raw output
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_early = ^{early_fixed, early_single};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  assign write_raw = {{(StoreW - RawW) {1'b0}}, write_check, write_data};

  generate
    for (k = 0; k < Slices; k = k + 1) begin : g_slice
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SliceW-1:0] write_port_rdata;
      /* verilator lint_on UNUSEDSIGNAL */

      rsf_ram_2p #(
          .DEPTH (SliceDepth),
          .WIDTH (SliceW),
          .ADDR_W(SliceAw)
      ) u_ram (
          .clk    (clk),
          .rst_n  (rst_n),
          .a_en   (read_en),
          .a_we   (1'b0),
          .a_addr (read_addr),
          .a_wdata({SliceW{1'b0}}),
          .a_rdata(read_raw[k*SliceW+:SliceW]),
          .b_en   (write_en),
          .b_we   (1'b1),
          .b_addr (write_addr),
          .b_wdata(write_raw[k*SliceW+:SliceW]),
          .b_rdata(write_port_rdata)
      );
    end
  endgenerate

  // words written since reset
  always @* begin
    written_d = written_q;
    if (write_en) begin
      written_d[write_addr] = 1'b1;
    end
  end

  rsf_preg #(
      .WIDTH(DEPTH)
  ) u_written (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (written_d),
      .q    (written_q),
      .err  (written_err)
  );

  // first and second cycle after the read
  rsf_preg #(
      .WIDTH(3)
  ) u_read_s1 (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({read_en, read_en & written_q[read_addr], known_s1_q}),
      .q    ({read_s1_q, known_s1_q, known_s2_q}),
      .err  (s1_err)
  );

  always @(posedge clk) begin
    if (read_s1_q) begin
      raw_q <= read_raw[RawW-1:0];
    end
  end

  assign double_d = known_s1_q & (|early_double);

  rsf_preg #(
      .WIDTH(1)
  ) u_double (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (double_d),
      .q    (read_double_q),
      .err  (flag_err)
  );

  // second cycle, corrected word
  assign read_data   = fixed_pad[DATA_W-1:0] & {DATA_W{known_s2_q}};
  assign read_single = known_s2_q & (|late_single) & ~(|late_double);
  assign err         = s1_err | flag_err | written_err;

  generate
    if (StoreW > RawW) begin : g_spare
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_spare = ^read_raw[StoreW-1:RawW];
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

endmodule
