// Checked 24-bit timestamp adder.
// A test request is held until a cycle in which the functional user leaves
// use_valid low. In that cycle a multiplexer feeds the next entry of the
// constant vector table into the same adder, and the sum is compared with
// the table. err holds the result of the last test.
module rsf_tsadd_chk (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        lat,
    input  wire        use_valid,
    input  wire [23:0] a,
    input  wire [23:0] b,
    output wire [23:0] sum,
    input  wire        tv_req,
    output wire        err,
    output wire        tv_done
);

  localparam integer TS_W = 24;
  localparam integer VEC_IDX_W = 4;
  localparam integer ROW_W = 3 * TS_W;

  wire [VEC_IDX_W-1:0] vector_q;
  wire                 test_active;
  reg  [    ROW_W-1:0] vector_row;
  wire [     TS_W-1:0] vector_a;
  wire [     TS_W-1:0] vector_b;
  wire [     TS_W-1:0] expect_sum;
  wire [     TS_W-1:0] operand_a;
  wire [     TS_W-1:0] operand_b;
  wire                 mismatch;

  // test vectors {a, b, sum}
  always @* begin
    case (vector_q)
      4'd0: vector_row = {24'h000000, 24'h000000, 24'h000000};
      4'd1: vector_row = {24'hFFFFFF, 24'h000001, 24'h000000};
      4'd2: vector_row = {24'h000001, 24'hFFFFFF, 24'h000000};
      4'd3: vector_row = {24'hAAAAAA, 24'h555555, 24'hFFFFFF};
      4'd4: vector_row = {24'h555555, 24'hAAAAAA, 24'hFFFFFF};
      4'd5: vector_row = {24'hFFFFFF, 24'hFFFFFF, 24'hFFFFFE};
      4'd6: vector_row = {24'h800000, 24'h800000, 24'h000000};
      4'd7: vector_row = {24'h7FFFFF, 24'h000001, 24'h800000};
      4'd8: vector_row = {24'h123456, 24'h654321, 24'h777777};
      4'd9: vector_row = {24'hF0F0F0, 24'h0F0F0F, 24'hFFFFFF};
      4'd10: vector_row = {24'h0F0F0F, 24'h0F0F0F, 24'h1E1E1E};
      4'd11: vector_row = {24'hAAAAAA, 24'hAAAAAA, 24'h555554};
      4'd12: vector_row = {24'h555555, 24'h555555, 24'hAAAAAA};
      4'd13: vector_row = {24'h000000, 24'hFFFFFF, 24'hFFFFFF};
      4'd14: vector_row = {24'hFFFFFF, 24'h000000, 24'hFFFFFF};
      4'd15: vector_row = {24'h333333, 24'hCCCCCD, 24'h000000};
      default: vector_row = {ROW_W{1'b0}};
    endcase
  end

  assign vector_a   = vector_row[ROW_W-1-:TS_W];
  assign vector_b   = vector_row[ROW_W-1-TS_W-:TS_W];
  assign expect_sum = vector_row[TS_W-1:0];

  // shared datapath
  assign operand_a  = test_active ? vector_a : a;
  assign operand_b  = test_active ? vector_b : b;
  assign sum        = operand_a + operand_b;

  // lat corrupts the expected sum so a healthy adder fails the test
  assign mismatch   = sum != (expect_sum ^ {{(TS_W - 1) {1'b0}}, lat});

  // test sequencing
  rsf_tv_seq #(
      .VEC_IDX_W(VEC_IDX_W)
  ) u_seq (
      .clk        (clk),
      .rst_n      (rst_n),
      .lat        (lat),
      .use_valid  (use_valid),
      .tv_req     (tv_req),
      .mismatch   (mismatch),
      .test_active(test_active),
      .vector     (vector_q),
      .err        (err),
      .tv_done    (tv_done)
  );

endmodule
