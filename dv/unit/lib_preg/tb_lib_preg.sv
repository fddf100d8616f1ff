// Unit test of rsf_preg
module tb_lib_preg;

  `include "lib_tb_check.svh"

  localparam int WIDTH = 8;
  localparam logic [WIDTH-1:0] RESET_VALUE = 8'hA5;
  localparam int CYCLES = 2000;

  logic             clk;
  logic             rst_n = 1'b0;
  logic             lat = 1'b0;
  logic             en = 1'b0;
  logic [WIDTH-1:0] d = '0;
  logic [WIDTH-1:0] q;
  logic             err;
  logic [WIDTH-1:0] model_q;
  logic             model_bad;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  rsf_preg #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (en),
      .d    (d),
      .q    (q),
      .err  (err)
  );

  task automatic check(string what);
    if (q !== model_q || err !== model_bad) begin
      $display("%%Error: %s: q %h err %b, expected q %h err %b", what, q, err, model_q, model_bad);
      errors++;
    end
  endtask

  initial begin
    repeat (3) @(posedge clk);
    #1;
    model_q   = RESET_VALUE;
    model_bad = 1'b0;
    check("in reset");
    rst_n = 1'b1;

    // random writes, some with the latent input
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      en  = ($urandom_range(0, 3) != 0);
      d   = WIDTH'($urandom);
      lat = ($urandom_range(0, 15) == 0);
      @(posedge clk);
      if (en) begin
        model_q   = d;
        model_bad = lat;
      end
      #1;
      check("random");
    end

    // stored bit flip
    @(negedge clk);
    en  = 1'b0;
    lat = 1'b0;
    for (int position = 0; position < WIDTH; position++) begin
      @(negedge clk);
      en = 1'b1;
      d  = WIDTH'($urandom);
      @(negedge clk);
      en = 1'b0;
      dut.value_q[position] = ~dut.value_q[position];
      #1;
      if (err !== 1'b1) begin
        $display("%%Error: flip of bit %0d not flagged", position);
        errors++;
      end
    end
    @(negedge clk);
    dut.parity_q = ~dut.parity_q;
    #1;
    if (err !== 1'b0) begin
      $display("%%Error: second flip should cancel the first");
      errors++;
    end

    // reset in the middle of a latent fault
    @(negedge clk);
    en  = 1'b1;
    lat = 1'b1;
    @(negedge clk);
    en = 1'b0;
    lat = 1'b0;
    rst_n = 1'b0;
    #1;
    model_q   = RESET_VALUE;
    model_bad = 1'b0;
    check("reset after latent write");

    finish_test();
  end

  initial begin
    #1_000_000;
    $fatal(1, "watchdog timeout");
  end

endmodule
