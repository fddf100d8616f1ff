// rsf_cal around the superframe boundary: pulse tolerance, swaps armed at every offset, slot-0 entries, APB accesses
module tb_cal_boundary;

  localparam int SF_CYCLES = 18432;
  localparam int SLOT_CYCLES = 18;
  localparam int SLOTS = 1024;
  localparam int PLANE_OFFSET = 4;
  localparam int LOOK_AHEAD = 2;

  `include "cal_dut.svh"

  bit     [ 6:0] bank_data          [2][4][SLOTS];
  bit            checking = 0;
  int            entry_checks = 0;
  int            boundary_checks = 0;
  int            swaps_seen = 0;
  int            offgrid_seen = 0;
  int            missing_seen = 0;
  bit            realigned = 0;
  longint        boundary_cycles    [$];
  logic   [47:0] boundary_times     [$];
  logic   [47:0] prev_time;
  bit     [47:0] grid_origin;
  longint        swap_boundary = -1;
  longint        next_pulse = -1;
  int            pulse_hold = 0;
  logic   [31:0] entry_history      [LOOK_AHEAD];
  int            history_valid = 0;
  bit            prev_bank;
  bit            sweep_checking = 0;
  int            sweep_realigns = 0;
  bit            prev_realign = 0;

  // the pulse pin, high for 4 cycles once per superframe
  always @(negedge clk) begin
    cycle++;
    if (next_pulse >= 0 && cycle == next_pulse) begin
      pulse_hold = 4;
      next_pulse = next_pulse + SF_CYCLES;
    end
    sf_pulse = pulse_hold > 0;
    if (pulse_hold > 0) pulse_hold--;
  end

  // The entry of a plane's slot must be on cal_entry from two cycles before
  // the slot starts, when the selector judges it, until the start itself.
  // Its bank is the one active at the start.
  always @(negedge clk) begin
    #1;
    if (rst_n && checking) begin
      if (cal_chk !== 7'b0) fail($sformatf("checker flags %b", cal_chk));
      if (cal_pulse_offgrid) offgrid_seen++;
      if (cal_pulse_missing) missing_seen++;
      if (cal_time !== prev_time + 48'd1 && !cal_pulse_offgrid)
        fail($sformatf("timebase went from %0d to %0d", prev_time, cal_time));
      if (cal_sf_start) begin
        boundary_cycles.push_back(cycle);
        boundary_times.push_back(cal_time);
        realigned = cal_pulse_offgrid;
        if (((cal_time - grid_origin) % SF_CYCLES) != 0)
          fail($sformatf("boundary at time %0d is off the grid of the load", cal_time));
      end
      if (cal_swapped) begin
        swaps_seen++;
        swap_boundary = cycle;
        if (!cal_sf_start) fail("swap away from a boundary");
      end
      if (cal_bank !== prev_bank && !cal_swapped) fail("bank changed without a swap");
      if (cal_swapped && cal_bank === prev_bank) fail("swap reported with the bank unchanged");
      for (int plane = 0; plane < 4; plane++) begin
        if (cal_phase == PLANE_OFFSET * plane && history_valid >= LOOK_AHEAD &&
            !(realigned && cal_slot == 0)) begin
          automatic bit [6:0] data = bank_data[cal_bank][plane][cal_slot];
          automatic bit [7:0] want = {^data, data};
          entry_checks++;
          if (cal_slot == 0) boundary_checks++;
          for (int back = 0; back <= LOOK_AHEAD; back++) begin
            automatic logic [7:0] seen = back == 0 ? cal_entry[8*plane+:8] :
                entry_history[back-1][8*plane+:8];
            if (seen !== want)
              fail($sformatf(
                   "plane %0d slot %0d bank %0d entry %h %0d cycles before the slot, expected %h",
                   plane,
                   cal_slot,
                   cal_bank,
                   seen,
                   back,
                   want
                   ));
          end
        end
      end
      entry_history[1] = entry_history[0];
      entry_history[0] = cal_entry;
      if (history_valid < LOOK_AHEAD) history_valid++;
    end
    prev_bank = cal_bank;
    prev_time = cal_time;
  end

  // Both banks hold zeros once the sweep has passed, and nothing is written
  // before the lock. Until then every entry must read empty and no checker
  // may fire, also after a pulse that restarts the counters during the sweep.
  always @(negedge clk) begin
    #1;
    if (rst_n && sweep_checking) begin
      if (cal_chk !== 7'b0) fail($sformatf("checker flags %b in or after the sweep", cal_chk));
      if (cal_entry !== 32'h0) fail($sformatf("entries %h in or after the sweep", cal_entry));
      if (prev_realign && !cal_realign) sweep_realigns++;
    end
    prev_realign = cal_realign;
  end

  // wait for the cycle a given number of cycles from a boundary, negative before it
  task automatic wait_offset(int offset);
    int position = offset < 0 ? SF_CYCLES + offset : offset;
    do begin
      @(negedge clk);
      #2;
    end while (!(cal_slot == position / SLOT_CYCLES && cal_phase == position % SLOT_CYCLES));
  endtask

  // One calendar access. Ready and read data are sampled in the middle of
  // the answering cycle, and the request drops before the next edge.
  task automatic access(bit write, int plane, int slot, bit [6:0] data);
    @(negedge clk);
    #2;
    csr_cal_wr_valid = write;
    csr_cal_rd_valid = !write;
    csr_cal_addr = 12'(plane * SLOTS + slot);
    csr_cal_wr_data = {1'b0, data};
    do begin
      @(negedge clk);
      #2;
    end while (!cal_rd_ready);
    if (write) bank_data[!cal_bank][plane][slot] = data;
    else if (cal_rd_data !== {^bank_data[!cal_bank][plane][slot], bank_data[!cal_bank][plane][slot]})
      fail($sformatf(
           "read back plane %0d slot %0d gave %h in slot %0d phase %0d, expected %h",
           plane,
           slot,
           cal_rd_data,
           cal_slot,
           cal_phase,
           {^bank_data[!cal_bank][plane][slot], bank_data[!cal_bank][plane][slot]}
           ));
    csr_cal_wr_valid = 1'b0;
    csr_cal_rd_valid = 1'b0;
  endtask

  // new shadow entries next to the boundary, each unlike its active twin
  task automatic refresh_shadow();
    int slots[6] = '{0, 1, 2, SLOTS - 3, SLOTS - 2, SLOTS - 1};
    for (int plane = 0; plane < 4; plane++)
      foreach (slots[index]) begin
        automatic bit [6:0] data = bank_data[cal_bank][plane][slots[index]] ^ 7'($urandom_range(1, 127));
        access(1'b1, plane, slots[index], data);
      end
  endtask

  // Arm a swap the given number of cycles from a boundary. Armed more than a
  // slot before it, the swap is taken there. Armed in the boundary cycle or
  // later, it waits for the next one. In between either is allowed.
  task automatic swap_at(int offset);
    longint armed_at;
    longint first_boundary;
    refresh_shadow();
    wait_offset(offset);
    csr_cal_swap_arm = 1'b1;
    armed_at = cycle;
    first_boundary = offset < 0 ? armed_at - offset : armed_at - offset + SF_CYCLES;
    do @(posedge clk); while (!cal_swapped);
    @(negedge clk);
    #2;
    csr_cal_swap_arm = 1'b0;
    if (offset < -SLOT_CYCLES && swap_boundary != first_boundary)
      fail($sformatf("swap armed %0d cycles before a boundary not taken there", -offset));
    if (offset > -SLOT_CYCLES && swap_boundary != first_boundary &&
        swap_boundary != first_boundary + SF_CYCLES)
      fail($sformatf("swap armed at offset %0d taken at neither boundary", offset));
    if (offset >= 0 && swap_boundary != first_boundary)
      fail($sformatf("swap armed %0d cycles after a boundary taken at that boundary", offset));
    $display("swap armed at offset %0d taken %0s", offset,
             swap_boundary == first_boundary ? "at the first boundary" : "one superframe later");
  endtask

  // Move one pulse by shift cycles. Within one cycle of the grid nothing
  // moves and nothing is reported. Further off, the boundary moves with the
  // pulse and the realignment is reported once, after a missing pulse if late.
  task automatic pulse_at(int shift);
    longint expected_cycle;
    logic [47:0] expected_time;
    int offgrid_before;
    int missing_before;
    while (next_pulse - cycle < 2000 || SF_CYCLES - (cal_slot * SLOT_CYCLES + cal_phase) < 2000)
      @(negedge clk);
    #2;
    expected_cycle = cycle + SF_CYCLES - (cal_slot * SLOT_CYCLES + cal_phase);
    expected_time = cal_time + 48'(expected_cycle - cycle);
    offgrid_before = offgrid_seen;
    missing_before = missing_seen;
    next_pulse = next_pulse + shift;
    boundary_cycles.delete();
    boundary_times.delete();
    while (cycle < expected_cycle + 40) @(negedge clk);
    #2;
    if (shift >= -1 && shift <= 1) begin
      next_pulse = next_pulse - shift;
      if (boundary_cycles.size() != 1 || boundary_cycles[0] != expected_cycle ||
          boundary_times[0] != expected_time)
        fail($sformatf("pulse %0d cycles off moved the boundary", shift));
      if (offgrid_seen != offgrid_before || missing_seen != missing_before)
        fail($sformatf("pulse %0d cycles off was reported", shift));
    end else begin
      if (boundary_cycles.size() == 0 ||
          boundary_cycles[boundary_cycles.size()-1] != expected_cycle + shift)
        fail($sformatf("pulse %0d cycles off did not move the boundary to it", shift));
      if (offgrid_seen != offgrid_before + 1)
        fail($sformatf(
             "pulse %0d cycles off gave %0d realignments", shift, offgrid_seen - offgrid_before));
      if (missing_seen != missing_before + (shift > 0 ? 1 : 0))
        fail($sformatf(
             "pulse %0d cycles off gave %0d missing pulses", shift, missing_seen - missing_before));
    end
    if (!cal_locked) fail("lock lost");
    $display("pulse %0d cycles off: %0d boundaries, %0d realigned, %0d missing", shift,
             boundary_cycles.size(), offgrid_seen - offgrid_before, missing_seen - missing_before);
  endtask

  initial begin
    int offsets[$];
    int shifts[$];
    reset_inputs(48'h0000_00FF_FF00);
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // two pulses that restart the counters while the sweep runs
    sweep_checking = 1;
    next_pulse = cycle + 50;
    while (cycle < 3000) @(negedge clk);
    next_pulse = cycle + 1;
    while (cycle < 3100) @(negedge clk);
    next_pulse = -1;

    // lock on the first pulse, after the sweep has cleared both banks
    while (cycle < 9000) @(negedge clk);
    csr_tb_arm = 1'b1;
    next_pulse = cycle + 100;
    while (!cal_tb_loaded) @(negedge clk);
    csr_tb_arm = 1'b0;
    #2;
    if (!cal_locked) fail("not locked after the load");
    sweep_checking = 0;
    if (sweep_realigns != 3)
      fail($sformatf("%0d pulses moved the counters, expected 2 in the sweep and 1 at the load",
                     sweep_realigns));
    prev_bank = cal_bank;
    grid_origin = csr_tb_load;
    checking = 1;

    // pulses one cycle early or late stay on the grid, two or more realign it
    shifts = '{-1, 1, 0, -1, 1, -2, 2, -3, 3, -1, 1};
    foreach (shifts[index]) pulse_at(shifts[index]);

    // swaps armed at every offset from two slots before a boundary to a slot after it
    for (int offset = -2 * SLOT_CYCLES; offset <= SLOT_CYCLES; offset++) offsets.push_back(offset);
    offsets.push_back(-200);
    offsets.push_back(100);
    foreach (offsets[index]) swap_at(offsets[index]);

    // shadow accesses that meet the look-ahead reads around a boundary
    for (int offset = -24; offset <= 24; offset++) begin
      automatic int plane = (offset + 24) % 4;
      automatic int slot = offset < 0 ? SLOTS - 1 : 0;
      wait_offset(offset);
      access(1'b1, plane, slot, bank_data[cal_bank][plane][slot] ^ 7'($urandom_range(1, 127)));
      access(1'b0, plane, slot, 7'd0);
    end
    wait_offset(SF_CYCLES / 2);

    $display("entry checks %0d, %0d of them in slot 0, swaps %0d", entry_checks, boundary_checks,
             swaps_seen);
    if (swaps_seen != offsets.size())
      fail($sformatf("%0d swaps for %0d arms", swaps_seen, offsets.size()));
    if (offgrid_seen != 4) fail($sformatf("%0d realignments, expected 4", offgrid_seen));
    if (boundary_checks < 4 * offsets.size()) fail("too few slot-0 checks");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #(10 * 4000000);
    $fatal(1, "watchdog timeout");
  end

endmodule
