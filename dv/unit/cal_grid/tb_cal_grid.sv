// rsf_cal timebase, pulses, look-ahead entries and the armed bank swap against a grid model
module tb_cal_grid;

  localparam int SF_CYCLES = 18432;
  localparam int SLOT_CYCLES = 18;
  localparam int SLOTS = 1024;
  localparam int PLANE_OFFSET = 4;
  // Pin to boundary: three cycles through the synchronizer and edge detector,
  // and five more while rsf_spr is warned
  localparam int PULSE_TO_BOUNDARY = 8;
  localparam int REALIGN_LEAD = 5;

  `include "cal_dut.svh"
  `include "unit_end.svh"

  bit     [ 6:0] bank_data          [2][4][SLOTS];
  bit            checking = 0;
  int            entry_checks = 0;
  int            offgrid_seen = 0;
  int            missing_seen = 0;
  int            swaps_seen = 0;
  bit     [47:0] grid_origin;
  bit            grid_known = 0;
  longint        next_pulse = -1;
  int            pulse_hold = 0;
  bit            skip_pulse = 0;
  bit            realigned = 0;
  bit            next_moves = 0;
  bit            last_moves = 0;
  longint        last_rise = -100;
  int            realign_checks = 0;

  // the pulse pin, high for 4 cycles once per superframe unless skipped.
  // The test sets next_moves before a pulse that loads or realigns.
  always @(negedge clk) begin
    cycle++;
    if (next_pulse >= 0 && cycle == next_pulse) begin
      if (!skip_pulse) begin
        pulse_hold = 4;
        last_rise  = cycle;
        last_moves = next_moves;
      end
      next_moves = 0;
      skip_pulse = 0;
      next_pulse = next_pulse + SF_CYCLES;
    end
    sf_pulse = pulse_hold > 0;
    if (pulse_hold > 0) pulse_hold--;
  end

  // the realignment warning covers exactly the cycles before the boundary of
  // a pulse that loads or realigns, and that boundary comes at a fixed time
  always @(negedge clk) begin
    #1;
    if (rst_n) begin
      automatic
      bit
      warned = last_moves && cycle >= last_rise + PULSE_TO_BOUNDARY - REALIGN_LEAD &&
          cycle < last_rise + PULSE_TO_BOUNDARY;
      if (cal_realign !== warned)
        fail($sformatf("realignment warning %b, expected %b", cal_realign, warned));
      if (last_moves && cycle == last_rise + PULSE_TO_BOUNDARY) begin
        realign_checks++;
        if (cal_sf_start !== 1'b1)
          fail($sformatf("no boundary %0d cycles after the pulse", PULSE_TO_BOUNDARY));
      end
    end
  end

  // grid model checks, every cycle
  always @(negedge clk) begin
    #1;
    if (rst_n && checking) begin
      if (cal_chk !== 7'b0) fail($sformatf("checker flags %b", cal_chk));
      if (cal_sf_start !== (cal_slot == 0 && cal_phase == 0)) fail("sf_start off slot 0 phase 0");
      if (cal_pulse_offgrid) offgrid_seen++;
      if (cal_pulse_missing) missing_seen++;
      if (cal_swapped) swaps_seen++;
      if (cal_sf_start && grid_known && ((cal_time - grid_origin) % SF_CYCLES) != 0)
        fail($sformatf("boundary at time %0d is off the grid of the load", cal_time));
      // a realignment leaves slot 0 of its superframe empty
      if (cal_sf_start) realigned = cal_pulse_offgrid;
      for (int plane = 0; plane < 4; plane++) begin
        if (cal_phase == PLANE_OFFSET * plane && !(realigned && cal_slot == 0)) begin
          automatic bit [6:0] data = bank_data[cal_bank][plane][cal_slot];
          automatic bit [7:0] want = {^data, data};
          entry_checks++;
          if (cal_entry[8*plane+:8] !== want)
            fail($sformatf(
                 "plane %0d slot %0d bank %0d entry %h, expected %h",
                 plane,
                 cal_slot,
                 cal_bank,
                 cal_entry[8*plane+:8],
                 want
                 ));
        end
      end
    end
  end

  // shadow bank write through the calendar port
  task automatic write_entry(int plane, int slot, bit [6:0] data);
    @(negedge clk);
    csr_cal_wr_valid = 1'b1;
    csr_cal_addr = 12'(plane * SLOTS + slot);
    csr_cal_wr_data = {1'b0, data};
    do @(posedge clk); while (!cal_rd_ready);
    bank_data[!cal_bank][plane][slot] = data;
    @(negedge clk);
    csr_cal_wr_valid = 1'b0;
  endtask

  task automatic read_entry(int plane, int slot, bit [6:0] data);
    @(negedge clk);
    csr_cal_rd_valid = 1'b1;
    csr_cal_addr = 12'(plane * SLOTS + slot);
    do @(posedge clk); while (!cal_rd_ready);
    #1;
    if (cal_rd_data !== {^data, data})
      fail($sformatf("read back plane %0d slot %0d gave %h", plane, slot, cal_rd_data));
    @(negedge clk);
    csr_cal_rd_valid = 1'b0;
  endtask

  task automatic fill_shadow(int seed);
    for (int plane = 0; plane < 4; plane++)
      for (int slot = 0; slot < SLOTS; slot++)
        write_entry(plane, slot, 7'((slot * 7 + plane * 3 + seed) % 128));
  endtask

  task automatic swap();
    @(negedge clk);
    csr_cal_swap_arm = 1'b1;
    do @(posedge clk); while (!cal_swapped);
    @(negedge clk);
    csr_cal_swap_arm = 1'b0;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  initial begin
    int missing_before;
    longint target;
    reset_inputs(48'h0000_1234_5678);
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // program the shadow bank right after reset, ahead of the sweep
    fill_shadow(1);
    read_entry(3, 1000, 7'((1000 * 7 + 9 + 1) % 128));

    // first pulse starts the grid and takes the armed load
    csr_tb_arm = 1'b1;
    next_moves = 1;
    next_pulse = cycle + 100;
    while (!cal_tb_loaded) @(negedge clk);
    csr_tb_arm = 1'b0;
    #1;
    if (!cal_locked) fail("not locked after the load");
    if (cal_time !== csr_tb_load)
      fail($sformatf("timebase %h in the cycle after the load", cal_time));
    grid_origin = csr_tb_load;
    grid_known = 1;
    checking = 1;

    // armed swap, new bank from slot 0 on
    swap();
    wait_cycles(2 * SF_CYCLES);
    if (offgrid_seen != 0 || missing_seen != 0) fail("pulse reported while on the grid");

    // fill the other bank and swap again
    fill_shadow(5);
    swap();
    if (swaps_seen != 2) fail($sformatf("%0d swaps, expected 2", swaps_seen));

    // one cycle early and one cycle late stay on the grid, without a warning
    while (next_pulse - cycle < 1000) @(negedge clk);
    next_pulse = next_pulse - 1;
    target = next_pulse;
    while (cycle < target + 20) @(negedge clk);
    next_pulse = next_pulse + 2;
    target = next_pulse;
    while (cycle < target + 20) @(negedge clk);
    next_pulse = next_pulse - 1;
    if (offgrid_seen != 0) fail($sformatf("%0d off-grid reports for pulses one cycle off", offgrid_seen));

    // an early pulse realigns the grid and keeps the lock
    while (next_pulse - cycle < 1000) @(negedge clk);
    next_pulse = next_pulse - 500;
    next_moves = 1;
    target = next_pulse;
    while (cycle < target + 20) @(negedge clk);
    if (offgrid_seen != 1)
      fail($sformatf("%0d off-grid reports for one early pulse", offgrid_seen));
    if (!cal_locked) fail("lock lost at a realignment");

    // a late pulse, then pulses on the new grid
    next_pulse = next_pulse + 700;
    next_moves = 1;
    target = next_pulse;
    while (cycle < target + 20) @(negedge clk);
    wait_cycles(SF_CYCLES);
    if (offgrid_seen != 2) fail($sformatf("%0d off-grid reports after a late pulse", offgrid_seen));

    // a missing pulse is reported and the counters run on
    missing_before = missing_seen;
    skip_pulse = 1;
    wait_cycles(2 * SF_CYCLES);
    if (missing_seen == missing_before) fail("missing pulse not reported");
    if (!cal_locked) fail("lock lost at a missing pulse");

    $display("entry checks %0d, swaps %0d, off-grid %0d, missing %0d", entry_checks, swaps_seen,
             offgrid_seen, missing_seen);
    if (entry_checks < 30000) fail("too few entry checks");
    if (realign_checks != 3)
      fail($sformatf("%0d boundaries after a moving pulse, expected 3", realign_checks));
    end_test(errors);
  end

  initial watchdog(400000);

endmodule
