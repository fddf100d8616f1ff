// SECDED decoder over LANES 64-bit lanes with per-word error flags
module rsf_secded_dec_w #(
    parameter integer LANES = 8
) (
    input  wire [LANES*64-1:0] data,
    input  wire [ LANES*8-1:0] check,
    output wire [LANES*64-1:0] data_out,
    output wire                err_single,
    output wire                err_double
);

  localparam integer LANE_W = 64;
  localparam integer CHECK_W = 8;

  wire [LANES-1:0] lane_single;
  wire [LANES-1:0] lane_double;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      rsf_secded_dec u_dec (
          .data      (data[lane*LANE_W+:LANE_W]),
          .check     (check[lane*CHECK_W+:CHECK_W]),
          .data_out  (data_out[lane*LANE_W+:LANE_W]),
          .err_single(lane_single[lane]),
          .err_double(lane_double[lane])
      );
    end
  endgenerate

  assign err_single = |lane_single;
  assign err_double = |lane_double;

endmodule
