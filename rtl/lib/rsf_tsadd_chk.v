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

  wire                 pending_q;
  wire                 pending_d;
  wire [VEC_IDX_W-1:0] vector_q;
  wire [VEC_IDX_W-1:0] vector_d;
  wire                 fail_q;
  wire                 done_q;
  wire                 pending_err;
  wire                 vector_err;
  wire                 fail_err;
  wire                 done_err;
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

  assign vector_a    = vector_row[ROW_W-1-:TS_W];
  assign vector_b    = vector_row[ROW_W-1-TS_W-:TS_W];
  assign expect_sum  = vector_row[TS_W-1:0];

  // shared datapath
  assign test_active = pending_q & ~use_valid;
  assign operand_a   = test_active ? vector_a : a;
  assign operand_b   = test_active ? vector_b : b;
  assign sum         = operand_a + operand_b;

  // lat corrupts the expected sum so a healthy adder fails the test
  assign mismatch    = sum != (expect_sum ^ {{(TS_W - 1) {1'b0}}, lat});

  // test state
  assign pending_d   = tv_req | (pending_q & ~test_active);
  assign vector_d    = vector_q + 1'b1;

  rsf_preg #(
      .WIDTH(1)
  ) u_pending (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (pending_d),
      .q    (pending_q),
      .err  (pending_err)
  );

  rsf_preg #(
      .WIDTH(VEC_IDX_W)
  ) u_vector (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (test_active),
      .d    (vector_d),
      .q    (vector_q),
      .err  (vector_err)
  );

  rsf_preg #(
      .WIDTH(1)
  ) u_fail (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (test_active),
      .d    (mismatch),
      .q    (fail_q),
      .err  (fail_err)
  );

  rsf_preg #(
      .WIDTH(1)
  ) u_done (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (test_active),
      .q    (done_q),
      .err  (done_err)
  );

  assign err     = fail_q | pending_err | vector_err | fail_err | done_err;
  assign tv_done = done_q;

endmodule
