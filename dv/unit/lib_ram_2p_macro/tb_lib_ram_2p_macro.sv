// Unit test of the rsf_ram_2p macro tilings against a reference array
module tb_lib_ram_2p_macro;

  `include "lib_tb_check.svh"

  localparam int SIZES = 9;
  localparam int DEPTHS[SIZES] = '{2048, 512, 64, 64, 64, 64, 64, 64, 32};
  localparam int WIDTHS[SIZES] = '{32, 34, 56, 55, 49, 48, 25, 19, 32};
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

    logic             a_en;
    logic             a_we;
    logic [AddrW-1:0] a_addr;
    logic [Width-1:0] a_wdata;
    logic [Width-1:0] a_rdata;
    logic             b_en;
    logic             b_we;
    logic [AddrW-1:0] b_addr;
    logic [Width-1:0] b_wdata;
    logic [Width-1:0] b_rdata;
    logic [Width-1:0] model_q    [Depth];
    logic             known_q    [Depth];
    logic [Width-1:0] a_expect_q;
    logic [Width-1:0] b_expect_q;
    logic             a_valid;
    logic             b_valid;
    int               collisions;

    rsf_ram_2p #(
        .DEPTH (Depth),
        .WIDTH (Width),
        .ADDR_W(AddrW)
    ) dut (
        .clk    (clk),
        .rst_n  (rst_n),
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

    function automatic logic [Width-1:0] random_word();
      logic [Width-1:0] word;
      for (int k = 0; k < Width; k += 32) word = {word, $urandom};
      return word;
    endfunction

    // Port A writes every word once, then both ports read and write at
    // random. Port B takes the address of port A in a quarter of the cycles,
    // and the top address bit flips every third cycle to cross banks.
    initial begin
      collisions = 0;
      a_valid = 1'b0;
      b_valid = 1'b0;
      for (int k = 0; k < Depth; k++) known_q[k] = 1'b0;
      {a_en, a_we, a_addr, a_wdata, b_en, b_we, b_addr, b_wdata} = '0;
      @(posedge rst_n);

      for (int cycle = 0; cycle < Depth + RANDOM_CYCLES; cycle++) begin
        @(negedge clk);
        if (a_valid && a_rdata !== a_expect_q)
          fail($sformatf(
               "%0dx%0d cycle %0d a_rdata %h, expected %h", Depth, Width, cycle, a_rdata, a_expect_q
               ));
        if (b_valid && b_rdata !== b_expect_q)
          fail($sformatf(
               "%0dx%0d cycle %0d b_rdata %h, expected %h", Depth, Width, cycle, b_rdata, b_expect_q
               ));

        if (cycle < Depth) begin
          a_en   = 1'b1;
          a_we   = 1'b1;
          a_addr = AddrW'(cycle);
          b_en   = 1'b0;
        end else begin
          a_en   = $urandom_range(0, 3) != 0;
          a_we   = $urandom_range(0, 1);
          a_addr = AddrW'($urandom);
          if (cycle % 3 == 0) a_addr[AddrW-1] = ~a_addr[AddrW-1];
          b_en   = $urandom_range(0, 3) != 0;
          b_we   = $urandom_range(0, 1);
          b_addr = ($urandom_range(0, 3) == 0) ? a_addr : AddrW'($urandom);
          if (a_en && a_we && b_en && b_we && a_addr == b_addr) b_we = 1'b0;
        end
        a_wdata = random_word();
        b_wdata = random_word();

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
        if (a_en && b_en && a_we != b_we && a_addr == b_addr) collisions++;
        if (a_en && a_we) begin
          model_q[a_addr] = a_wdata;
          known_q[a_addr] = 1'b1;
        end
        if (b_en && b_we) begin
          model_q[b_addr] = b_wdata;
          known_q[b_addr] = 1'b1;
        end
      end

      @(negedge clk);
      a_en = 1'b0;
      b_en = 1'b0;
      if (collisions < 100)
        fail($sformatf(
             "%0dx%0d only %0d same-address read and write cycles", Depth, Width, collisions));
      done[i] = 1'b1;
    end
  end

  // Reads on both ports reaching the last bank and tile of each expected
  // tiling. A size mapped differently does not build. The 32 x 32 table
  // stays in flops.
  always @(posedge clk) begin
    last_reads[0] += int'(g_size[0].dut.g_macro.g_bank[1].g_tile[0].g_1024x32.u_macro.A_REN)
        + int'(g_size[0].dut.g_macro.g_bank[1].g_tile[0].g_1024x32.u_macro.B_REN);
    last_reads[1] += int'(g_size[1].dut.g_macro.g_bank[0].g_tile[2].g_512x16.u_macro.A_REN)
        + int'(g_size[1].dut.g_macro.g_bank[0].g_tile[2].g_512x16.u_macro.B_REN);
    last_reads[2] += int'(g_size[2].dut.g_macro.g_bank[0].g_tile[1].g_64x32.u_macro.A_REN)
        + int'(g_size[2].dut.g_macro.g_bank[0].g_tile[1].g_64x32.u_macro.B_REN);
    last_reads[3] += int'(g_size[3].dut.g_macro.g_bank[0].g_tile[1].g_64x32.u_macro.A_REN)
        + int'(g_size[3].dut.g_macro.g_bank[0].g_tile[1].g_64x32.u_macro.B_REN);
    last_reads[4] += int'(g_size[4].dut.g_macro.g_bank[0].g_tile[1].g_64x32.u_macro.A_REN)
        + int'(g_size[4].dut.g_macro.g_bank[0].g_tile[1].g_64x32.u_macro.B_REN);
    last_reads[5] += int'(g_size[5].dut.g_macro.g_bank[0].g_tile[1].g_64x32.u_macro.A_REN)
        + int'(g_size[5].dut.g_macro.g_bank[0].g_tile[1].g_64x32.u_macro.B_REN);
    last_reads[6] += int'(g_size[6].dut.g_macro.g_bank[0].g_tile[0].g_64x32.u_macro.A_REN)
        + int'(g_size[6].dut.g_macro.g_bank[0].g_tile[0].g_64x32.u_macro.B_REN);
    last_reads[7] += int'(g_size[7].dut.g_macro.g_bank[0].g_tile[0].g_64x22.u_macro.A_REN)
        + int'(g_size[7].dut.g_macro.g_bank[0].g_tile[0].g_64x22.u_macro.B_REN);
    last_reads[8] += int'(g_size[8].dut.a_read_en) + int'(g_size[8].dut.b_read_en);
  end

  initial begin
    done  = '0;
    rst_n = 1'b0;
    for (int k = 0; k < SIZES; k++) last_reads[k] = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    wait (&done);

    for (int k = 0; k < SIZES; k++) begin
      if (last_reads[k] < RANDOM_CYCLES / 4)
        fail($sformatf(
             "%0dx%0d only %0d reads of the last macro", DEPTHS[k], WIDTHS[k], last_reads[k]));
    end
    for (int k = 0; k < DEPTHS[8]; k++) begin
      if (g_size[8].dut.g_flops.mem_q[k] !== g_size[8].model_q[k])
        fail($sformatf(
             "32x32 flop word %0d %h, expected %h",
             k,
             g_size[8].dut.g_flops.mem_q[k],
             g_size[8].model_q[k]
             ));
    end
    finish_test();
  end

  initial begin
    repeat (2048 + RANDOM_CYCLES + 100) @(posedge clk);
    $fatal(1, "watchdog timeout");
  end

endmodule
