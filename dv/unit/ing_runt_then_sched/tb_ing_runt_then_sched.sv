// rsf_ing with no room for another cell: runts and scheduled packets offered back to back
module tb_ing_runt_then_sched;

  localparam int CREDIT_CLASS = 0;
  localparam int SCHED_CLASS = 3;
  localparam int PACKETS = 7;

  `include "ing_dut.svh"
  `include "unit_end.svh"
  `include "ing_host.svh"
  `include "rsf_drop.vh"

  // back-to-back train, one packet a row
  int train_dest[PACKETS] = '{3, 1, 3, 3, 1, 2, 1};
  int train_class[PACKETS] = '{
      CREDIT_CLASS, SCHED_CLASS, CREDIT_CLASS, CREDIT_CLASS, SCHED_CLASS, CREDIT_CLASS, SCHED_CLASS
  };
  int train_bytes[PACKETS] = '{32, 64, 16, 32, 64, 32, 64};
  bit train_gap[PACKETS] = '{0, 0, 0, 0, 0, 1, 0};

  int runt_drops = 0;
  int sched_cap_drops = 0;

  always @(posedge clk) begin
    if (rst_n && ing_drop_evt[RSF_DROP_ING_RUNT]) runt_drops++;
    if (rst_n && ing_drop_evt[RSF_DROP_ING_SCHED_CAP]) sched_cap_drops++;
  end

  // Every beat of the train must be taken in the cycle it is first offered
  task automatic send_train();
    for (int packet = 0; packet < PACKETS; packet++) begin
      int beats = (train_bytes[packet] + 15) / 16;
      for (int beat = 0; beat < beats; beat++) begin
        if (beat > 0 && train_gap[packet]) begin
          @(negedge clk);
          s_axis_tvalid = 0;
        end
        @(negedge clk);
        drive_beat(train_dest[packet], train_class[packet], train_bytes[packet], beat,
                   {4{$urandom}});
        #1;
        if (!s_axis_tready)
          fail($sformatf("beat %0d of train packet %0d (%0d bytes, class %0d) waits for tready",
                         beat, packet, train_bytes[packet], train_class[packet]));
        for (int waited = 0; !s_axis_tready; waited++) begin
          if (waited == 1000) $fatal(1, "train stuck at the port");
          @(negedge clk);
          #1;
        end
      end
    end
    @(negedge clk);
    s_axis_tvalid = 0;
  endtask

  initial begin
    int held;
    int free_before;
    int expect_runts;
    int expect_sched;
    reset_inputs();
    csr_voq_cap = 12'd4095;
    csr_class_mode = 8'(2) << (2 * SCHED_CLASS);
    release_reset();

    // Fill until two cells are free, with no go and no pop. Then the free margin leaves no
    // room for any further cell.
    fill_buffer(2);
    free_before = dut.free_cells;
    $display("buffer filled, %0d cells free at cycle %0d", free_before, cycle);
    if (free_before != 2) fail($sformatf("fill ended with %0d free cells, not 2", free_before));

    // Runts are taken whole and scheduled packets go through to be dropped at tlast
    runt_drops = 0;
    sched_cap_drops = 0;
    send_train();
    repeat (20) @(negedge clk);
    expect_runts = 0;
    expect_sched = 0;
    for (int packet = 0; packet < PACKETS; packet++) begin
      if (train_class[packet] == SCHED_CLASS) expect_sched++;
      else expect_runts++;
    end
    $display("train done at cycle %0d: %0d runt and %0d ING_SCHED_CAP drops, %0d cells free",
             cycle, runt_drops, sched_cap_drops, dut.free_cells);
    if (runt_drops != expect_runts)
      fail($sformatf("%0d runt drops, expected %0d", runt_drops, expect_runts));
    if (sched_cap_drops != expect_sched)
      fail($sformatf("%0d ING_SCHED_CAP drops, expected %0d", sched_cap_drops, expect_sched));
    if (dut.free_cells != free_before) fail("a cell of the train was stored");

    // A 48-byte credit packet is no runt, so its first cell is held after two beats
    offer_packet(3, CREDIT_CLASS, 48, 200, held);
    $display("48-byte credit packet held at beat %0d", held);
    if (held != 2)
      fail($sformatf("48-byte credit packet held at beat %0d, not after its first two", held));
    repeat (100) @(negedge clk);

    end_test(errors);
  end

  initial watchdog(400000);

endmodule
