// Test-vector runs shared by the checked comparator and adder testbenches

localparam int TABLE_ROUNDS = 3;
localparam int VECTORS = 16;

// one test: request while busy, then an idle cycle
task automatic run_test(input logic latent, input logic expect_err);
  @(negedge clk);
  tv_req = 1'b1;
  use_valid = 1'b1;
  lat = latent;
  @(negedge clk);
  tv_req = 1'b0;
  repeat ($urandom_range(
      0, 3
  )) begin
    if (tv_done !== 1'b0) fail("test ran while use_valid was high");
    @(negedge clk);
  end
  use_valid = 1'b0;
  @(negedge clk);
  lat = 1'b0;
  use_valid = 1'b1;
  if (tv_done !== 1'b1) fail("tv_done missing after the idle cycle");
  if (err !== expect_err) fail($sformatf("err %b after test, expected %b", err, expect_err));
  @(negedge clk);
  if (tv_done !== 1'b0) fail("tv_done longer than one cycle");
endtask

task automatic run_vector_tests();
  // every vector several times, then the latent fault, then recovery
  for (int test = 0; test < TABLE_ROUNDS * VECTORS; test++) run_test(1'b0, 1'b0);
  run_test(1'b1, 1'b1);
  run_test(1'b0, 1'b0);

  // a request made in the only idle cycle of a busy stretch
  @(negedge clk);
  use_valid = 1'b0;
  tv_req = 1'b1;
  @(negedge clk);
  tv_req = 1'b0;
  use_valid = 1'b0;
  @(negedge clk);
  if (tv_done !== 1'b1 || err !== 1'b0) fail("request in an idle cycle");

  // stored bit flip in the vector index
  @(negedge clk);
  dut.u_seq.u_vector.value_q[0] = ~dut.u_seq.u_vector.value_q[0];
  #1;
  if (err !== 1'b1) fail("vector index flip not flagged");
endtask
