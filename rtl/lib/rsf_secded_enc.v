// Hsiao (72,64) SECDED encoder, lat flips check bit 0
module rsf_secded_enc (
    input  wire [63:0] data,
    input  wire        lat,
    output wire [ 7:0] check
);

  `include "rsf_secded_h.vh"

  genvar row;
  generate
    for (row = 0; row < RSF_SECDED_CHECK_W; row = row + 1) begin : g_row
      if (row == 0) begin : g_lat
        assign check[row] = (^(data & RSF_SECDED_H[row*RSF_SECDED_DATA_W+:RSF_SECDED_DATA_W])) ^ lat;
      end else begin : g_plain
        assign check[row] = ^(data & RSF_SECDED_H[row*RSF_SECDED_DATA_W+:RSF_SECDED_DATA_W]);
      end
    end
  endgenerate

endmodule
