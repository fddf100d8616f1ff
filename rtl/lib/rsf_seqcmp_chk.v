// Checked 12-bit modular sequence comparator.
// A test request is held until a cycle in which the functional user leaves
// use_valid low. In that cycle a multiplexer feeds the next entry of the
// constant vector table into the same subtractor, and the outputs are
// compared with the table. err holds the result of the last test.
module rsf_seqcmp_chk (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        lat,
    input  wire        use_valid,
    input  wire [11:0] a,
    input  wire [11:0] b,
    output wire [11:0] diff,
    output wire        a_behind_b,
    output wire        equal,
    input  wire        tv_req,
    output wire        err,
    output wire        tv_done
);

  localparam integer SEQ_W = 12;
  localparam integer VEC_IDX_W = 4;
  localparam integer ROW_W = 3 * SEQ_W + 2;

  wire [VEC_IDX_W-1:0] vector_q;
  wire                 test_active;
  reg  [    ROW_W-1:0] vector_row;
  wire [    SEQ_W-1:0] vector_a;
  wire [    SEQ_W-1:0] vector_b;
  wire [    SEQ_W-1:0] expect_diff;
  wire                 expect_behind;
  wire                 expect_equal;
  wire [    SEQ_W-1:0] operand_a;
  wire [    SEQ_W-1:0] operand_b;
  wire                 mismatch;

  // test vectors {a, b, diff, a_behind_b, equal}
  always @* begin
    case (vector_q)
      4'd0: vector_row = {12'h000, 12'h000, 12'h000, 1'b0, 1'b1};
      4'd1: vector_row = {12'hFFF, 12'hFFF, 12'h000, 1'b0, 1'b1};
      4'd2: vector_row = {12'h000, 12'h001, 12'hFFF, 1'b1, 1'b0};
      4'd3: vector_row = {12'hFFF, 12'h000, 12'hFFF, 1'b1, 1'b0};
      4'd4: vector_row = {12'h001, 12'h000, 12'h001, 1'b0, 1'b0};
      4'd5: vector_row = {12'hAAA, 12'h555, 12'h555, 1'b0, 1'b0};
      4'd6: vector_row = {12'h555, 12'hAAA, 12'hAAB, 1'b1, 1'b0};
      4'd7: vector_row = {12'h800, 12'h000, 12'h800, 1'b1, 1'b0};
      4'd8: vector_row = {12'h7FF, 12'h000, 12'h7FF, 1'b0, 1'b0};
      4'd9: vector_row = {12'h000, 12'h800, 12'h800, 1'b1, 1'b0};
      4'd10: vector_row = {12'h000, 12'h7FF, 12'h801, 1'b1, 1'b0};
      4'd11: vector_row = {12'h123, 12'h456, 12'hCCD, 1'b1, 1'b0};
      4'd12: vector_row = {12'hF0F, 12'h0F0, 12'hE1F, 1'b1, 1'b0};
      4'd13: vector_row = {12'h0F0, 12'hF0F, 12'h1E1, 1'b0, 1'b0};
      4'd14: vector_row = {12'h5A5, 12'h5A5, 12'h000, 1'b0, 1'b1};
      4'd15: vector_row = {12'h3C3, 12'hC3C, 12'h787, 1'b0, 1'b0};
      default: vector_row = {ROW_W{1'b0}};
    endcase
  end

  assign vector_a = vector_row[ROW_W-1-:SEQ_W];
  assign vector_b = vector_row[ROW_W-1-SEQ_W-:SEQ_W];
  assign expect_diff = vector_row[ROW_W-1-2*SEQ_W-:SEQ_W];
  assign expect_behind = vector_row[1];
  assign expect_equal = vector_row[0];

  // shared datapath
  assign operand_a = test_active ? vector_a : a;
  assign operand_b = test_active ? vector_b : b;
  assign diff = operand_a - operand_b;
  assign a_behind_b = diff[SEQ_W-1];
  assign equal = ~|diff;

  // lat corrupts the expected diff so a healthy datapath fails the test
  assign mismatch      = {diff, a_behind_b, equal} !=
                         {expect_diff ^ {{(SEQ_W - 1){1'b0}}, lat}, expect_behind, expect_equal};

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
