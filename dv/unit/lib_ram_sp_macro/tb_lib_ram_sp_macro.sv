// Unit test of the rsf_ram_sp macro tilings against a reference array
module tb_lib_ram_sp_macro;

  `include "lib_tb_check.svh"

  localparam int SIZES = 6;
  localparam int DEPTHS[SIZES] = '{8192, 2048, 512, 512, 4096, 64};
  localparam int WIDTHS[SIZES] = '{8, 576, 576, 64, 16, 16};
  localparam int RANDOM_CYCLES = 8000;

  logic             clk;
  logic             rst_n;
  logic [SIZES-1:0] done;
  int               last_reads[SIZES];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  for (genvar i = 0; i < SIZES; i++) begin : g_size
    localparam int Depth = DEPTHS[i];
    localparam int Width = WIDTHS[i];
    localparam int AddrW = $clog2(Depth);

    logic             en;
    logic             we;
    logic [AddrW-1:0] addr;
    logic [Width-1:0] wdata;
    logic [Width-1:0] rdata;
    logic [Width-1:0] model_q      [Depth];
    logic             known_q      [Depth];
    logic [Width-1:0] expect_q;
    logic             expect_valid;
    int               reads;

    rsf_ram_sp #(
        .DEPTH (Depth),
        .WIDTH (Width),
        .ADDR_W(AddrW)
    ) dut (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    function automatic logic [Width-1:0] random_word();
      logic [Width-1:0] word;
      for (int k = 0; k < Width; k += 32) word = {word, $urandom};
      return word;
    endfunction

    // Every word is written once in order, then random reads and writes
    // follow with the top address bit flipped every third cycle, so reads
    // alternate between banks and the bank register is exercised.
    initial begin
      reads = 0;
      expect_valid = 1'b0;
      for (int k = 0; k < Depth; k++) known_q[k] = 1'b0;
      {en, we, addr, wdata} = '0;
      @(posedge rst_n);

      for (int cycle = 0; cycle < Depth + RANDOM_CYCLES; cycle++) begin
        @(negedge clk);
        if (expect_valid && rdata !== expect_q)
          fail($sformatf(
               "%0dx%0d cycle %0d rdata %h, expected %h", Depth, Width, cycle, rdata, expect_q));

        if (cycle < Depth) begin
          en   = 1'b1;
          we   = 1'b1;
          addr = AddrW'(cycle);
        end else begin
          en   = $urandom_range(0, 3) != 0;
          we   = $urandom_range(0, 2) == 0;
          addr = AddrW'($urandom);
          if (cycle % 3 == 0) addr[AddrW-1] = ~addr[AddrW-1];
        end
        wdata = random_word();

        @(posedge clk);
        if (en && we) begin
          model_q[addr] = wdata;
          known_q[addr] = 1'b1;
        end else if (en) begin
          expect_q = model_q[addr];
          expect_valid = known_q[addr];
          reads++;
        end
      end

      @(negedge clk);
      en = 1'b0;
      if (reads < RANDOM_CYCLES / 3) fail($sformatf("%0dx%0d only %0d reads", Depth, Width, reads));
      done[i] = 1'b1;
    end
  end

  // Reads reaching the last bank and tile of each expected tiling. A size
  // mapped differently does not build. The 64 x 16 table stays in flops.
  always @(posedge clk) begin
    last_reads[0] += int'(g_size[0].dut.g_macro.g_bank[1].g_tile[0].g_4096x8.u_macro.A_REN);
    last_reads[1] += int'(g_size[1].dut.g_macro.g_bank[0].g_tile[8].g_2048x64.u_macro.A_REN);
    last_reads[2] += int'(g_size[2].dut.g_macro.g_bank[0].g_tile[8].g_512x64.u_macro.A_REN);
    last_reads[3] += int'(g_size[3].dut.g_macro.g_bank[0].g_tile[0].g_512x64.u_macro.A_REN);
    last_reads[4] += int'(g_size[4].dut.g_macro.g_bank[0].g_tile[0].g_4096x16.u_macro.A_REN);
    last_reads[5] += int'(g_size[5].dut.read_en);
  end

  initial begin
    done  = '0;
    rst_n = 1'b0;
    for (int k = 0; k < SIZES; k++) last_reads[k] = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    wait (&done);

    for (int k = 0; k < SIZES; k++) begin
      if (last_reads[k] < RANDOM_CYCLES / 8)
        fail($sformatf(
             "%0dx%0d only %0d reads of the last macro", DEPTHS[k], WIDTHS[k], last_reads[k]));
    end
    for (int k = 0; k < DEPTHS[5]; k++) begin
      if (g_size[5].dut.g_flops.mem_q[k] !== g_size[5].model_q[k])
        fail($sformatf(
             "64x16 flop word %0d %h, expected %h",
             k,
             g_size[5].dut.g_flops.mem_q[k],
             g_size[5].model_q[k]
             ));
    end
    finish_test();
  end

  initial begin
    repeat (8192 + RANDOM_CYCLES + 100) @(posedge clk);
    $fatal(1, "watchdog timeout");
  end

endmodule
