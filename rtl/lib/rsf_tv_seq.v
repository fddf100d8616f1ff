// Test-vector sequencer of the checked primitives.
// A request is held until a cycle in which the functional user leaves
// use_valid low. That cycle applies the current vector, steps the index
// and stores the mismatch from the datapath, and tv_done follows one cycle later.
// err holds the result of the last test and the parity of every register.
module rsf_tv_seq #(
    parameter integer VEC_IDX_W = 4
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 lat,
    input  wire                 use_valid,
    input  wire                 tv_req,
    input  wire                 mismatch,
    output wire                 test_active,
    output wire [VEC_IDX_W-1:0] vector,
    output wire                 err,
    output wire                 tv_done
);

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

  assign test_active = pending_q & ~use_valid;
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

  assign vector  = vector_q;
  assign err     = fail_q | pending_err | vector_err | fail_err | done_err;
  assign tv_done = done_q;

endmodule
