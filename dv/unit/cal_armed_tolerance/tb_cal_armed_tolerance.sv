// rsf_cal armed loads on a locked endpoint, with the pulse on the grid, one cycle off and further off
module tb_cal_armed_tolerance;

  localparam int SF_CYCLES = 18432;
  localparam int SLOT_CYCLES = 18;

  `include "cal_dut.svh"
  `include "unit_end.svh"

  longint        next_pulse = -1;
  int            pulse_hold = 0;
  bit            checking = 0;
  logic   [47:0] prev_time;
  longint        boundary_cycles  [$];
  logic   [47:0] boundary_times   [$];
  int            offgrid_seen = 0;
  int            loads_seen = 0;
  longint        load_cycle = -1;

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

  // Boundaries and the timebase, which only jumps at a load
  always @(negedge clk) begin
    #1;
    if (rst_n && checking) begin
      if (cal_chk !== 7'b0) fail($sformatf("checker flags %b", cal_chk));
      if (cal_pulse_offgrid) offgrid_seen++;
      if (cal_tb_loaded) begin
        loads_seen++;
        load_cycle = cycle;
      end
      if (cal_time !== prev_time + 48'd1 && !cal_tb_loaded)
        fail($sformatf("timebase went from %0d to %0d without a load", prev_time, cal_time));
      if (cal_sf_start) begin
        boundary_cycles.push_back(cycle);
        boundary_times.push_back(cal_time);
      end
    end
    prev_time = cal_time;
  end

  // One armed pulse moved by shift cycles from the expected boundary. Within
  // one cycle the grid stays and the load lands on the expected boundary.
  // Further off, the grid moves to the pulse and the load lands there.
  task automatic armed_pulse(int shift, logic [47:0] value);
    longint expected_cycle;
    longint want_cycle;
    int offgrid_before;
    int loads_before;
    while (next_pulse - cycle < 2000 || SF_CYCLES - (cal_slot * SLOT_CYCLES + cal_phase) < 2000)
      @(negedge clk);
    #2;
    expected_cycle = cycle + SF_CYCLES - (cal_slot * SLOT_CYCLES + cal_phase);
    want_cycle = (shift >= -1 && shift <= 1) ? expected_cycle : expected_cycle + shift;
    offgrid_before = offgrid_seen;
    loads_before = loads_seen;
    csr_tb_load = value;
    csr_tb_arm = 1'b1;
    next_pulse = next_pulse + shift;
    boundary_cycles.delete();
    boundary_times.delete();
    while (cycle < expected_cycle + 40) begin
      @(negedge clk);
      #2;
      if (cal_tb_loaded) csr_tb_arm = 1'b0;
    end
    // the pulses stay where the grid is now
    if (shift >= -1 && shift <= 1) next_pulse = next_pulse - shift;
    if (loads_seen != loads_before + 1)
      fail($sformatf("pulse %0d cycles off gave %0d loads", shift, loads_seen - loads_before));
    else if (load_cycle != want_cycle)
      fail($sformatf(
           "pulse %0d cycles off loaded at cycle %0d, expected %0d", shift, load_cycle, want_cycle
           ));
    if (boundary_cycles.size() == 0 || boundary_cycles[$] != want_cycle)
      fail($sformatf(
           "pulse %0d cycles off left the boundary at %0d, expected %0d",
           shift,
           boundary_cycles.size() == 0 ? -1 : boundary_cycles[$],
           want_cycle
           ));
    else if (boundary_times[$] !== value)
      fail($sformatf(
           "pulse %0d cycles off: time %h at the boundary, expected TB_LOAD %h",
           shift,
           boundary_times[$],
           value
           ));
    if (shift >= -1 && shift <= 1 && boundary_cycles.size() != 1)
      fail($sformatf("pulse %0d cycles off made %0d boundaries", shift, boundary_cycles.size()));
    if (offgrid_seen != offgrid_before)
      fail($sformatf("armed pulse %0d cycles off reported as off the grid", shift));
    if (!cal_locked) fail("lock lost");
    $display("armed pulse %0d cycles off: load at %0d, %0d boundaries", shift,
             load_cycle - expected_cycle, boundary_cycles.size());
  endtask

  initial begin
    int shifts[$];
    reset_inputs(48'h0000_0100_0000);
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // lock on the first pulse once the sweep is over
    while (cycle < 9000) @(negedge clk);
    csr_tb_arm = 1'b1;
    next_pulse = cycle + 100;
    while (!cal_tb_loaded) @(negedge clk);
    csr_tb_arm = 1'b0;
    #2;
    if (!cal_locked) fail("not locked after the load");
    prev_time = cal_time;
    checking = 1;

    // armed loads with the pulse early, late, on the grid and beyond the tolerance
    shifts = '{-1, 1, 0, 1, -1, -2, 2, -1, 1};
    foreach (shifts[index])
    armed_pulse(shifts[index], 48'h0000_0200_0000 + 48'(index) * 48'h10_0000);

    end_test(errors);
  end

  initial watchdog(400000);

endmodule
