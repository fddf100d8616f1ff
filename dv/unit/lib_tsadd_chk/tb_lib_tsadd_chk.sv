// Unit test of rsf_tsadd_chk, functional sum and test vectors
module tb_lib_tsadd_chk;

  localparam int CYCLES = 20000;
  localparam int TABLE_ROUNDS = 3;
  localparam int VECTORS = 16;

  logic        clk;
  logic        rst_n;
  logic        lat;
  logic        use_valid;
  logic [23:0] a;
  logic [23:0] b;
  logic [23:0] sum;
  logic        tv_req;
  logic        err;
  logic        tv_done;
  int          errors;
  int          requests;
  int          done_count;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  rsf_tsadd_chk dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .lat      (lat),
      .use_valid(use_valid),
      .a        (a),
      .b        (b),
      .sum      (sum),
      .tv_req   (tv_req),
      .err      (err),
      .tv_done  (tv_done)
  );

  task automatic fail(string what);
    $display("%%Error: %s at %0t", what, $time);
    errors++;
  endtask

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

  initial begin
    errors = 0;
    rst_n = 1'b0;
    lat = 1'b0;
    use_valid = 1'b0;
    tv_req = 1'b0;
    a = '0;
    b = '0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // functional sum with no test pending
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      longint expect_sum;
      @(negedge clk);
      use_valid = 1'b1;
      a = 24'($urandom);
      b = (cycle % 3 == 0) ? 24'(-a + $urandom_range(0, 3)) : 24'($urandom);
      #1;
      expect_sum = (longint'(a) + longint'(b)) % (longint'(1) << 24);
      if (sum !== 24'(expect_sum)) fail($sformatf("sum of %h and %h is %h", a, b, sum));
      if (err !== 1'b0 || tv_done !== 1'b0) fail("checker active without a request");
    end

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
    dut.u_vector.value_q[0] = ~dut.u_vector.value_q[0];
    #1;
    if (err !== 1'b1) fail("vector index flip not flagged");

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (CYCLES + 2000) @(posedge clk);
    $fatal(1, "watchdog timeout");
  end

endmodule
