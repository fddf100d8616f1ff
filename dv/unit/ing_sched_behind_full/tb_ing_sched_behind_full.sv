// rsf_ing with the cell buffer nearly full and nothing served: a credit packet whose second cell
// finds no room, then a scheduled packet behind it
module tb_ing_sched_behind_full;

  localparam int CREDIT_CLASS = 0;
  localparam int SCHED_CLASS = 3;
  localparam int HOLD_LIMIT = 16;

  `include "ing_dut.svh"
  `include "unit_end.svh"
  `include "ing_host.svh"

  int sched_wait = 0;
  int sched_wait_max = 0;

  // A scheduled beat may wait a few cycles for the assembly buffers, never longer
  always @(negedge clk) begin
    #2;
    if (rst_n && s_axis_tvalid && s_axis_tuser == 2'(SCHED_CLASS) && !s_axis_tready) begin
      sched_wait++;
      if (sched_wait > sched_wait_max) sched_wait_max = sched_wait;
      if (sched_wait == HOLD_LIMIT + 1)
        fail($sformatf("scheduled beat held for more than %0d cycles", HOLD_LIMIT));
    end else sched_wait = 0;
  end

  initial begin
    int held;
    int free_before;
    reset_inputs();
    csr_voq_cap = 12'd4095;
    csr_class_mode = 8'(2) << (2 * SCHED_CLASS);
    release_reset();

    // fill the buffer with credit packets until three cells are free, with no go and no pop
    fill_buffer(3);
    free_before = dut.free_cells;
    $display("buffer filled, %0d cells free at cycle %0d", free_before, cycle);

    // The first cell is stored and the second, of 32 bytes, has no room. Its beats must stay
    // at the port, so the scheduled packet is not stuck behind them.
    offer_packet(3, CREDIT_CLASS, 96, 200, held);
    $display("96-byte credit packet %0s at cycle %0d, %0d cells free",
             held < 0 ? "taken whole" : "held at the port", cycle, dut.free_cells);
    if (held < 0) begin
      offer_packet(1, SCHED_CLASS, 64, 5000, held);
      if (held >= 0) fail("scheduled packet behind the held credit cell never taken");
    end else begin
      if (held != 4)
        fail($sformatf("credit packet held at beat %0d, not at the first beat of its second cell",
                       held));
      if (dut.free_cells != free_before - 1) fail("first cell of the held credit packet not stored");
    end
    repeat (100) @(negedge clk);
    $display("longest wait of a scheduled beat %0d cycles", sched_wait_max);

    end_test(errors);
  end

  initial watchdog(400000);

endmodule
