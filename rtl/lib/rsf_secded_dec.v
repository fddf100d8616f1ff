// Hsiao (72,64) SECDED decoder.
// The syndrome is the received check byte against the check byte recomputed
// from the data. An odd syndrome that matches a data column flips that bit,
// and one of weight one is a check-bit error. Every other nonzero syndrome
// is reported as uncorrectable.
module rsf_secded_dec (
    input  wire [63:0] data,
    input  wire [ 7:0] check,
    output wire [63:0] data_out,
    output wire        err_single,
    output wire        err_double
);

  `include "rsf_secded_h.vh"

  wire [RSF_SECDED_CHECK_W-1:0] check_recomputed;
  wire [RSF_SECDED_CHECK_W-1:0] syndrome;
  wire [ RSF_SECDED_DATA_W-1:0] flip;
  wire [RSF_SECDED_CHECK_W-1:0] check_hit;
  wire                          syndrome_odd;
  wire                          syndrome_zero;

  rsf_secded_enc u_enc (
      .data (data),
      .lat  (1'b0),
      .check(check_recomputed)
  );

  assign syndrome      = check_recomputed ^ check;
  assign syndrome_odd  = ^syndrome;
  assign syndrome_zero = ~|syndrome;

  // column match per data bit
  genvar bit_index;
  genvar row;
  generate
    for (bit_index = 0; bit_index < RSF_SECDED_DATA_W; bit_index = bit_index + 1) begin : g_data
      wire [RSF_SECDED_CHECK_W-1:0] column;
      for (row = 0; row < RSF_SECDED_CHECK_W; row = row + 1) begin : g_column
        assign column[row] = RSF_SECDED_H[row*RSF_SECDED_DATA_W+bit_index];
      end
      assign flip[bit_index] = (syndrome == column);
    end

    for (row = 0; row < RSF_SECDED_CHECK_W; row = row + 1) begin : g_check
      assign check_hit[row] = (syndrome == ({{(RSF_SECDED_CHECK_W - 1) {1'b0}}, 1'b1} << row));
    end
  endgenerate

  assign data_out   = data ^ flip;
  assign err_single = syndrome_odd & ((|flip) | (|check_hit));
  assign err_double = ~syndrome_zero & ~err_single;

endmodule
