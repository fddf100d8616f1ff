// Unit test of rsf_seqcmp_chk, functional compare and test vectors
module tb_lib_seqcmp_chk;

  `include "lib_tb_check.svh"

  localparam int CYCLES = 20000;

  logic        clk;
  logic        rst_n;
  logic        lat;
  logic        use_valid;
  logic [11:0] a;
  logic [11:0] b;
  logic [11:0] diff;
  logic        a_behind_b;
  logic        equal;
  logic        tv_req;
  logic        err;
  logic        tv_done;
  int          requests;
  int          done_count;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  rsf_seqcmp_chk dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (lat),
      .use_valid (use_valid),
      .a         (a),
      .b         (b),
      .diff      (diff),
      .a_behind_b(a_behind_b),
      .equal     (equal),
      .tv_req    (tv_req),
      .err       (err),
      .tv_done   (tv_done)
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

    // functional compare with no test pending
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      logic [11:0] expect_diff;
      @(negedge clk);
      use_valid = 1'b1;
      a = 12'($urandom);
      case (cycle % 4)
        0: b = a;
        1: b = a - 12'($urandom_range(1, 2048));
        2: b = a + 12'($urandom_range(1, 2048));
        default: b = 12'($urandom);
      endcase
      #1;
      expect_diff = a - b;
      if (diff !== expect_diff) fail($sformatf("diff of %h and %h is %h", a, b, diff));
      if (a_behind_b !== (b != a && ((b - a) % 4096) <= 2048))
        fail($sformatf("a_behind_b for %h, %h", a, b));
      if (equal !== (a == b)) fail("equal");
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
