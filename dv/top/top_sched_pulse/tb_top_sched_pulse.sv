// Superframe pulses one cycle off, 100 cycles early, 100 cycles late and missing, with scheduled
// cells in flight

module tb_top_sched_pulse;
  import rsf_tb_pkg::*;

  localparam int STEP = 100;
  localparam int EDGE_MARGIN = 8;
  localparam int LOOK_AHEAD = 64;
  localparam int EARLY_TRIES = 3;

  task automatic wait_pulse();
    longint pulses = tb_top.h.pulse.count;
    while (tb_top.h.pulse.count == pulses) tb_top.h.wait_cycles(1);
    tb_top.h.wait_cycles(64);
  endtask

  // Interrupt bits seen on every endpoint, cleared afterwards; the lock must hold
  task automatic expect_interrupts(bit offgrid, bit missing, bit check_missing, string what);
    bit [31:0] status;
    bit [31:0] value;
    for (int e = 0; e < TB_NUM_EP; e++) begin
      tb_top.h.read_reg(e, RSF_REG_INT_STATUS, status);
      tb_top.h.read_reg(e, RSF_REG_STATUS, value);
      if (status[RSF_INT_PULSE_OFFGRID] != offgrid ||
          (check_missing && status[RSF_INT_PULSE_MISSING] != missing))
        tb_top.h.sb.error($sformatf("ep%0d after %s: INT_STATUS %08x", e, what, status));
      if (!value[RSF_STATUS_LOCKED]) tb_top.h.sb.error($sformatf("ep%0d lost the lock after %s", e, what));
      if (tb_top.h.fault[e]) tb_top.h.sb.error($sformatf("ep%0d raised fault after %s", e, what));
      tb_top.h.write_reg(e, RSF_REG_INT_STATUS, status);
    end
    $display("%s handled by cycle %0d", what, tb_top.h.cycle);
  endtask

  // Held cells that would fall due inside the step of a pulse STEP cycles early at cycle pulse,
  // away from the edges where the model lets a cell go either way
  function automatic int due_inside_step(longint pulse);
    longint at = pulse + tb_top.h.model.lock_latency;
    int count = 0;
    for (int e = 0; e < TB_NUM_EP; e++)
    foreach (tb_top.h.model.held[e][i]) begin
      automatic rsf_sched_cell c = tb_top.h.model.held[e][i];
      if (c.verdict == SCHED_RELEASE && c.due >= at + EDGE_MARGIN && c.due <= at + STEP - EDGE_MARGIN)
        count++;
    end
    return count;
  endfunction

  function automatic int late_predicted();
    int total = 0;
    for (int e = 0; e < TB_NUM_EP; e++) total += tb_top.env.predicted(e, RSF_DROP_SCHED_LATE);
    return total;
  endfunction

  // Single-cell packets, since a step may drop any cell
  initial if (tb_top.h.selected("top_sched_pulse")) begin
    longint stop;
    int late_before;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 600_000;
    tb_top.env.delay = 1_024;
    tb_top.env.skew_planes(40);
    for (int e = 0; e < TB_NUM_EP; e++)
    for (int p = 0; p < TB_NUM_PLANES; p++)
    for (int s = 0; s < RSF_SLOTS; s += 2)
    tb_top.env.wanted[e].entry[p][s] = tb_top.env.entry(e ^ 1, tb_top.env.SCHED_CLASS);
    tb_top.env.setup();
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.write_reg(e, RSF_REG_INT_STATUS, 32'h7FF);

    stop = tb_top.h.cycle + (6 + EARLY_TRIES) * RSF_SF_CYCLES;
    for (int e = 0; e < TB_NUM_EP; e++) begin
      automatic int ep = e;
      fork
        tb_top.env.feed(ep, stop, 16'h1 << (ep ^ 1), RSF_MIN_PKT_BYTES, 1500, 16'h1 << (ep ^ 1),
                        60, 30, 1);
      join_none
    end

    // One cycle late stays on the grid
    tb_top.env.wait_mid_superframe();
    tb_top.h.pulse.next_pulse += 1;
    wait_pulse();
    expect_interrupts(0, 0, 1, "a pulse one cycle late");

    // Early: the timebase jumps ahead and the cells due in between are late. A destination gets
    // a scheduled cell only every 200 cycles or so, so we pass over boundaries whose step would
    // hold none of them.
    for (int tries = 1;; tries++) begin
      tb_top.env.wait_mid_superframe();
      while (tb_top.h.cycle < tb_top.h.pulse.next_pulse - STEP - LOOK_AHEAD) tb_top.h.wait_cycles(1);
      if (tries == EARLY_TRIES || due_inside_step(tb_top.h.pulse.next_pulse - STEP) != 0) break;
      wait_pulse();
    end
    late_before = late_predicted();
    tb_top.h.pulse.next_pulse -= STEP;
    wait_pulse();
    expect_interrupts(1, 0, 0, "a pulse 100 cycles early");
    $display("cells stepped over by the early pulse: %0d", late_predicted() - late_before);
    if (late_predicted() == late_before)
      tb_top.h.sb.error("no scheduled cell was due inside the step of the early pulse");

    // Late: the timebase steps back and every countdown is reloaded
    tb_top.env.wait_mid_superframe();
    tb_top.h.pulse.next_pulse += STEP;
    wait_pulse();
    expect_interrupts(1, 0, 0, "a pulse 100 cycles late");

    // Missing: reported, the counters run on and the next pulse is on the grid again
    tb_top.env.wait_mid_superframe();
    tb_top.h.pulse.next_pulse += tb_top.h.pulse.period;
    tb_top.h.wait_cycles(tb_top.env.to_boundary() + 512);
    expect_interrupts(0, 1, 1, "a missing pulse");
    wait_pulse();
    expect_interrupts(0, 0, 1, "the pulse after the missing one");
    if (tb_top.h.model.pulses_off_grid != 2)
      tb_top.h.sb.error($sformatf("model saw %0d pulses off the grid, 2 were made",
                                  tb_top.h.model.pulses_off_grid));
    wait fork;
    tb_top.env.drain();
    tb_top.env.close("top_sched_pulse", 1, 500);
  end
endmodule
