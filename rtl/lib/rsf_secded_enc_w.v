// SECDED encoder over LANES 64-bit lanes, check byte k protects lane k
module rsf_secded_enc_w #(
    parameter integer LANES = 8
) (
    input  wire [LANES*64-1:0] data,
    input  wire                lat,
    output wire [ LANES*8-1:0] check
);

  localparam integer LANE_W = 64;
  localparam integer CHECK_W = 8;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      rsf_secded_enc u_enc (
          .data (data[lane*LANE_W+:LANE_W]),
          .lat  (lat),
          .check(check[lane*CHECK_W+:CHECK_W])
      );
    end
  endgenerate

endmodule
