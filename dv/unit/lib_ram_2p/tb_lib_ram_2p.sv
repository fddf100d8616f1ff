// Unit test of rsf_ram_2p behavioral model with its bound checker
module tb_lib_ram_2p;

  `include "lib_tb_check.svh"

  localparam int CYCLES = 20000;
  localparam int DEPTH = 32;

  logic        clk;
  logic        a_en;
  logic        a_we;
  logic [ 4:0] a_addr;
  logic [31:0] a_wdata;
  logic [31:0] a_rdata;
  logic        b_en;
  logic        b_we;
  logic [ 4:0] b_addr;
  logic [31:0] b_wdata;
  logic [31:0] b_rdata;
  logic [31:0] model_q    [DEPTH];
  logic        known_q    [DEPTH];
  logic [31:0] a_expect_q;
  logic [31:0] b_expect_q;
  logic        a_valid;
  logic        b_valid;
  int          collisions;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  rsf_ram_2p #(
      .DEPTH (DEPTH),
      .WIDTH (32),
      .ADDR_W(5)
  ) dut (
      .clk    (clk),
      .rst_n  (1'b1),
      .a_en   (a_en),
      .a_we   (a_we),
      .a_addr (a_addr),
      .a_wdata(a_wdata),
      .a_rdata(a_rdata),
      .b_en   (b_en),
      .b_we   (b_we),
      .b_addr (b_addr),
      .b_wdata(b_wdata),
      .b_rdata(b_rdata)
  );

  initial begin
    collisions = 0;
    a_valid = 1'b0;
    b_valid = 1'b0;
    for (int i = 0; i < DEPTH; i++) known_q[i] = 1'b0;
    {a_en, a_we, a_addr, a_wdata, b_en, b_we, b_addr, b_wdata} = '0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (a_valid) check_word($sformatf("cycle %0d a_rdata", cycle), a_rdata, a_expect_q);
      if (b_valid) check_word($sformatf("cycle %0d b_rdata", cycle), b_rdata, b_expect_q);

      a_en = $urandom_range(0, 3) != 0;
      a_we = $urandom_range(0, 1);
      a_addr = 5'($urandom);
      a_wdata = $urandom;
      b_en = $urandom_range(0, 3) != 0;
      b_we = $urandom_range(0, 1);
      b_addr = ($urandom_range(0, 3) == 0) ? a_addr : 5'($urandom);
      b_wdata = $urandom;
      if (a_en && a_we && b_en && b_we && a_addr == b_addr) b_we = 1'b0;

      @(posedge clk);

      // reads see the word before this cycle's writes
      if (a_en && !a_we) begin
        a_expect_q = model_q[a_addr];
        a_valid = known_q[a_addr];
      end
      if (b_en && !b_we) begin
        b_expect_q = model_q[b_addr];
        b_valid = known_q[b_addr];
      end
      if ((a_en && a_we && b_en && !b_we && a_addr == b_addr) || (b_en && b_we && a_en && !a_we && a_addr == b_addr))
        collisions++;
      if (a_en && a_we) begin
        model_q[a_addr] = a_wdata;
        known_q[a_addr] = 1'b1;
      end
      if (b_en && b_we) begin
        model_q[b_addr] = b_wdata;
        known_q[b_addr] = 1'b1;
      end
    end
    if (collisions < 100)
      fail($sformatf("only %0d same-address read and write cycles", collisions));

    finish_test();
  end

  initial begin
    repeat (CYCLES + 100) @(posedge clk);
    $fatal(1, "watchdog timeout");
  end

endmodule
