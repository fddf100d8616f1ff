// Unit test of rsf_ram_sp behavioral model at two sizes
module tb_lib_ram_sp;

  `include "lib_tb_check.svh"

  localparam int CYCLES = 20000;

  logic        clk;
  logic        en;
  logic        we;
  logic [ 5:0] addr;
  logic [15:0] wdata;
  logic [15:0] rdata;
  logic        big_en;
  logic        big_we;
  logic [12:0] big_addr;
  logic [ 7:0] big_wdata;
  logic [ 7:0] big_rdata;
  logic [15:0] model_q          [  64];
  logic [ 7:0] big_model_q      [8192];
  logic        known_q          [  64];
  logic        big_known_q      [8192];
  logic [15:0] expect_q;
  logic [ 7:0] big_expect_q;
  logic        expect_valid;
  logic        big_expect_valid;
  int          reads;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  rsf_ram_sp #(
      .DEPTH (64),
      .WIDTH (16),
      .ADDR_W(6)
  ) dut (
      .clk  (clk),
      .rst_n(1'b1),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  rsf_ram_sp #(
      .DEPTH (8192),
      .WIDTH (8),
      .ADDR_W(13)
  ) dut_big (
      .clk  (clk),
      .rst_n(1'b1),
      .en   (big_en),
      .we   (big_we),
      .addr (big_addr),
      .wdata(big_wdata),
      .rdata(big_rdata)
  );

  initial begin
    reads = 0;
    expect_valid = 1'b0;
    big_expect_valid = 1'b0;
    for (int i = 0; i < 64; i++) known_q[i] = 1'b0;
    for (int i = 0; i < 8192; i++) big_known_q[i] = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    big_en = 1'b0;
    big_we = 1'b0;
    big_addr = '0;
    big_wdata = '0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // rdata holds the last read through writes and idle cycles
      if (expect_valid) check_word($sformatf("cycle %0d rdata", cycle), rdata, expect_q);
      if (big_expect_valid)
        check_word($sformatf("cycle %0d 8192x8 rdata", cycle), big_rdata, big_expect_q);

      en = $urandom_range(0, 3) != 0;
      we = $urandom_range(0, 1);
      addr = 6'($urandom);
      wdata = 16'($urandom);
      big_en = $urandom_range(0, 3) != 0;
      big_we = (cycle < 4000) ? 1'b1 : ($urandom_range(0, 2) == 0);
      big_addr = (cycle < 4000) ? 13'(cycle) : 13'($urandom);
      if (cycle % 3 == 0) big_addr[12] = ~big_addr[12];
      big_wdata = 8'($urandom);

      @(posedge clk);
      if (en && we) begin
        model_q[addr] = wdata;
        known_q[addr] = 1'b1;
      end else if (en) begin
        expect_q = model_q[addr];
        expect_valid = known_q[addr];
        reads++;
      end
      if (big_en && big_we) begin
        big_model_q[big_addr] = big_wdata;
        big_known_q[big_addr] = 1'b1;
      end else if (big_en) begin
        big_expect_q = big_model_q[big_addr];
        big_expect_valid = big_known_q[big_addr];
      end
    end
    if (reads < CYCLES / 4) fail($sformatf("only %0d reads", reads));

    finish_test();
  end

  initial begin
    repeat (CYCLES + 100) @(posedge clk);
    $fatal(1, "watchdog timeout");
  end

endmodule
