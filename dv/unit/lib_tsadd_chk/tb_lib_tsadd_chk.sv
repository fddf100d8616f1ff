// Unit test of rsf_tsadd_chk, functional sum and test vectors
module tb_lib_tsadd_chk;

  `include "lib_tb_check.svh"

  localparam int CYCLES = 20000;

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

  `include "lib_tv_test.svh"

  initial begin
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

    run_vector_tests();
    finish_test();
  end

  initial begin
    repeat (CYCLES + 2000) @(posedge clk);
    $fatal(1, "watchdog timeout");
  end

endmodule
