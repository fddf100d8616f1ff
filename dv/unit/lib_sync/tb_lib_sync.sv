// Unit test of rsf_sync2 and rsf_rst_sync
module tb_lib_sync;

  `include "lib_tb_check.svh"

  localparam int CYCLES = 2000;

  logic clk;
  logic rst_n;
  logic d;
  logic q;
  logic rst_n_out;
  logic history_q [3];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  rsf_sync2 u_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (d),
      .q    (q)
  );

  rsf_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_out)
  );

  initial begin
    rst_n = 1'b0;
    d = 1'b1;
    repeat (2) @(posedge clk);
    #1;
    if (q !== 1'b0 || rst_n_out !== 1'b0) fail("outputs in reset");

    // deassert between edges, out goes high on the second edge
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    if (rst_n_out !== 1'b0) fail("reset released after one edge");
    @(posedge clk);
    #1;
    if (rst_n_out !== 1'b1) fail("reset not released after two edges");

    // q is d delayed by two edges
    for (int i = 0; i < 3; i++) history_q[i] = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle > 2 && q !== history_q[1]) fail("sync2 delay");
      d = $urandom_range(0, 1);
      @(posedge clk);
      history_q[1] = history_q[0];
      history_q[0] = d;
    end

    // asynchronous assertion in the middle of a cycle
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    #1;
    if (rst_n_out !== 1'b0 || q !== 1'b0) fail("asynchronous assertion");
    #3;
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    if (rst_n_out !== 1'b0) fail("second release after one edge");
    @(posedge clk);
    #1;
    if (rst_n_out !== 1'b1) fail("second release after two edges");

    finish_test();
  end

  initial begin
    repeat (CYCLES + 100) @(posedge clk);
    $fatal(1, "watchdog timeout");
  end

endmodule
