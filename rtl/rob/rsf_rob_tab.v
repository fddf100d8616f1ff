// Window table of the resequencer, one word per window in two-port RAM slices.
// The word is cut into codewords of up to 64 data bits, each with its own
// SECDED check byte. The syndrome is taken from the raw RAM output and
// registered with it, and an uncorrectable error goes straight into a flag
// flop, so the corrected word appears in the second cycle after the read
// without a second syndrome tree in front of the user. A word that has never
// been written since reset, or was cleared since its last write, reads as
// zero and not known, so no init walk is needed.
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
    input  wire              clear_en,
    input  wire [ADDR_W-1:0] clear_addr,
    output wire [DATA_W-1:0] read_data,
    output wire              read_known,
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

  `include "rsf_secded_h.vh"

  wire [   PadW-1:0] write_pad;
  wire [Words*8-1:0] write_check;
  wire [ StoreW-1:0] write_raw;
  wire [ StoreW-1:0] read_raw;
  reg  [ DATA_W-1:0] raw_q;
  wire [   PadW-1:0] raw_pad;
  wire [   PadW-1:0] flip_pad;
  wire [Words*8-1:0] syndrome;
  reg  [Words*8-1:0] syndrome_q;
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

  // Data bit whose column the syndrome names
  function automatic [63:0] flips_of;
    input [7:0] syn;
    integer bit_index;
    integer row;
    reg [7:0] column;
    begin
      for (bit_index = 0; bit_index < 64; bit_index = bit_index + 1) begin
        for (row = 0; row < 8; row = row + 1) begin
          column[row] = RSF_SECDED_H[row*64+bit_index];
        end
        flips_of[bit_index] = (syn == column);
      end
    end
  endfunction

  // A syndrome of weight one is an error in the check byte
  function automatic is_unit;
    input [7:0] syn;
    integer row;
    begin
      is_unit = 1'b0;
      for (row = 0; row < 8; row = row + 1) begin
        if (syn == (8'd1 << row)) begin
          is_unit = 1'b1;
        end
      end
    end
  endfunction

  assign write_pad = {{(PadW - DATA_W) {1'b0}}, write_data};
  assign raw_pad   = {{(PadW - DATA_W) {1'b0}}, read_raw[DATA_W-1:0]};

  genvar k;
  generate
    for (k = 0; k < Words; k = k + 1) begin : g_word
      wire [ 7:0] recomputed;
      wire [63:0] early_flip;
      wire [63:0] late_flip;
      wire        early_single;
      wire        late_hit;

      rsf_secded_enc u_enc (
          .data (write_pad[k*64+:64]),
          .lat  (lat),
          .check(write_check[k*8+:8])
      );

      rsf_secded_enc u_syndrome (
          .data (raw_pad[k*64+:64]),
          .lat  (1'b0),
          .check(recomputed)
      );

      assign syndrome[k*8+:8] = recomputed ^ read_raw[DATA_W+k*8+:8];

      // uncorrectable check on the raw macro output
      assign early_flip = flips_of(syndrome[k*8+:8]);
      assign early_single = (^syndrome[k*8+:8]) & ((|early_flip) | is_unit(syndrome[k*8+:8]));

      // correction from the registered syndrome
      assign late_flip = flips_of(syndrome_q[k*8+:8]);
      assign flip_pad[k*64+:64] = late_flip;
      assign late_hit = (^syndrome_q[k*8+:8]) & ((|late_flip) | is_unit(syndrome_q[k*8+:8]));
      assign late_single[k] = late_hit;

      // a correction into the padding means a multi-bit error
      if (k == Words - 1 && PadW > DATA_W) begin : g_pad
        assign early_double[k] = ((|syndrome[k*8+:8]) & ~early_single) | (|early_flip[63:DATA_W-k*64]);
        assign late_double[k] = ((|syndrome_q[k*8+:8]) & ~late_hit) | (|late_flip[63:DATA_W-k*64]);
      end else begin : g_full
        assign early_double[k] = (|syndrome[k*8+:8]) & ~early_single;
        assign late_double[k]  = (|syndrome_q[k*8+:8]) & ~late_hit;
      end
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

  // Words written since reset. A clear wins over a write to the same word.
  always @* begin
    written_d = written_q;
    if (write_en) begin
      written_d[write_addr] = 1'b1;
    end
    if (clear_en) begin
      written_d[clear_addr] = 1'b0;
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
      raw_q      <= read_raw[DATA_W-1:0];
      syndrome_q <= syndrome;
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
  assign read_data   = (raw_q ^ flip_pad[DATA_W-1:0]) & {DATA_W{known_s2_q}};
  assign read_known  = known_s2_q;
  assign read_single = known_s2_q & (|late_single) & ~(|late_double);
  assign err         = s1_err | flag_err | written_err;

  generate
    if (StoreW > RawW) begin : g_spare
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_spare = ^read_raw[StoreW-1:RawW];
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // the padding flips only feed the uncorrectable flag
  generate
    if (PadW > DATA_W) begin : g_pad_flip
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_pad = ^flip_pad[PadW-1:DATA_W];
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

endmodule
