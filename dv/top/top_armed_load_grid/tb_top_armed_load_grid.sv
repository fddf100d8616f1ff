// Armed loads on a locked endpoint at pulses one cycle early and one cycle late

module tb_top_armed_load_grid;
  import rsf_tb_pkg::*;

  // Every load steps the timebase forward, by less than half the stamp range
  localparam longint LOCK_LOAD = 48'h0000_0010_0000;
  localparam int NUM_PHASES = 2;
  localparam int VICTIM[NUM_PHASES] = '{0, 1};
  localparam int SHIFT[NUM_PHASES] = '{-1, 1};
  localparam longint LOAD[NUM_PHASES] = '{48'h0012_3456_7001, 48'h00AB_0090_F00D};
  localparam longint STAMP_MASK = 64'hFF_FFFF;
  localparam int GUARD = 32;
  localparam int AFTER_CYCLES = 6_000;
  localparam int MIN_CELLS = 16;
  localparam int NOW_SLACK = 4;
  localparam int MAX_REPORTS = 5;

  // Timebase of each endpoint as boundary cycle and the value it read there
  longint base_cycle[TB_NUM_EP];
  longint base_value[TB_NUM_EP];
  bit loaded[TB_NUM_EP];

  function automatic longint expected_stamp(int ep, longint at);
    return (base_value[ep] + at - base_cycle[ep]) & STAMP_MASK;
  endfunction

  function automatic void clear_logs();
    for (int p = 0; p < TB_NUM_PLANES; p++)
    for (int e = 0; e < TB_NUM_EP; e++) begin
      tb_top.h.plane[p].in_times[e].delete();
      tb_top.h.plane[p].in_hdrs[e].delete();
    end
  endfunction

  // Only keepalives and scheduled cells carry cal_time. Credit and control cells carry the send
  // time, which the scoreboard checks on its own.
  function automatic bit carries_timebase(rsf_hdr_t h);
    return h.kind == RSF_KIND_KEEPALIVE || h.kind == RSF_KIND_SCHED;
  endfunction

  // Stamps of the logged cells of ep sent in [from, to) against the timebase, and the slot phase
  // of plane p, 4p + 4 cycles after a slot start of the grid that begins at the boundary value
  function automatic int check_cells(int ep, longint from, longint to, string what);
    int checked = 0;
    int reports = 0;
    for (int p = 0; p < TB_NUM_PLANES; p++) begin
      foreach (tb_top.h.plane[p].in_times[ep][i]) begin
        longint sent = tb_top.h.plane[p].in_times[ep][i];
        rsf_hdr_t h = rsf_decode_hdr(tb_top.h.plane[p].in_hdrs[ep][i]);
        longint want = expected_stamp(ep, sent);
        longint phase = ((longint'(h.stamp) - base_value[ep]) & STAMP_MASK) % RSF_SLOT_CYCLES;
        if (sent < from || sent >= to || !carries_timebase(h)) continue;
        checked++;
        if (h.stamp != want && reports < MAX_REPORTS) begin
          reports++;
          tb_top.h.sb.error($sformatf(
                            "ep%0d %s: plane %0d cell with beat 0 in cycle %0d has stamp %06x, timebase %06x",
                            ep, what, p, sent, h.stamp, want));
        end
        if (phase != 4 * p + 4 && reports < MAX_REPORTS) begin
          reports++;
          tb_top.h.sb.error($sformatf(
                            "ep%0d %s: plane %0d cell in cycle %0d starts at slot phase %0d, expected %0d",
                            ep, what, p, sent, phase, 4 * p + 4));
        end
      end
    end
    return checked;
  endfunction

  // A keepalive sent after the lock gives the cycle in which the timebase read TB_LOAD
  task automatic learn_lock();
    longint start;
    tb_top.h.wait_cycles(2 * GUARD);
    clear_logs();
    start = tb_top.h.cycle;
    tb_top.h.wait_cycles(2_000);
    for (int e = 0; e < TB_NUM_EP; e++) begin
      int last = -1;
      foreach (tb_top.h.plane[0].in_hdrs[e][i])
      if (carries_timebase(rsf_decode_hdr(tb_top.h.plane[0].in_hdrs[e][i]))) last = i;
      if (last < 0) begin
        tb_top.h.sb.error($sformatf("ep%0d sent no keepalive on plane 0 after the lock", e));
        continue;
      end
      base_value[e] = LOCK_LOAD;
      base_cycle[e] = tb_top.h.plane[0].in_times[e][last] -
          ((rsf_decode_hdr(tb_top.h.plane[0].in_hdrs[e][last]).stamp - LOCK_LOAD) & STAMP_MASK);
      $display("ep%0d: timebase read TB_LOAD in cycle %0d", e, base_cycle[e]);
      if (check_cells(e, start, tb_top.h.cycle, "after the lock") < MIN_CELLS)
        tb_top.h.sb.error($sformatf("ep%0d: too few keepalives after the lock to check", e));
    end
  endtask

  // TB_NOW against the timebase, read once
  task automatic check_now(int ep);
    rsf_apb_req low = new;
    bit [31:0] high;
    longint now;
    longint want;
    low.addr = RSF_REG_TB_NOW_LO;
    tb_top.h.apb[ep].queue.push_back(low);
    while (!low.done) tb_top.h.wait_cycles(1);
    tb_top.h.read_reg(ep, RSF_REG_TB_NOW_HI, high);
    now  = {high[15:0], low.rdata};
    want = base_value[ep] + low.end_time - base_cycle[ep];
    if (now > want || now < want - NOW_SLACK)
      tb_top.h.sb.error($sformatf("ep%0d: TB_NOW reads %012x in cycle %0d, timebase %012x", ep,
                                  now, low.end_time, want));
  endtask

  task automatic lock();
    bit [31:0] status;
    longint pulses;
    for (int e = 0; e < TB_NUM_EP; e++) begin
      tb_top.h.write_reg(e, RSF_REG_TB_LOAD_LO, LOCK_LOAD[31:0]);
      tb_top.h.write_reg(e, RSF_REG_TB_LOAD_HI, 32'(LOCK_LOAD[47:32]));
      tb_top.h.write_reg(e, RSF_REG_TB_CTRL, 1 << RSF_TB_CTRL_ARM);
    end
    pulses = tb_top.h.pulse.count;
    while (tb_top.h.pulse.count == pulses) tb_top.h.wait_cycles(1);
    tb_top.h.wait_cycles(2 * GUARD);
    for (int e = 0; e < TB_NUM_EP; e++) begin
      tb_top.h.read_reg(e, RSF_REG_STATUS, status);
      if (!status[RSF_STATUS_LOCKED]) tb_top.h.sb.error($sformatf("ep%0d: not locked after an armed pulse", e));
    end
  endtask

  task automatic armed_phase(int phase);
    int victim = VICTIM[phase];
    longint pin;
    longint boundary;
    longint pulses;
    bit [31:0] value;
    int checked;

    while (tb_top.h.pulse.next_pulse - tb_top.h.cycle < 4_000) tb_top.h.wait_cycles(16);
    tb_top.h.write_reg(victim, RSF_REG_TB_LOAD_LO, LOAD[phase][31:0]);
    tb_top.h.write_reg(victim, RSF_REG_TB_LOAD_HI, 32'(LOAD[phase][47:32]));
    tb_top.h.write_reg(victim, RSF_REG_TB_CTRL, 1 << RSF_TB_CTRL_ARM);
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.write_reg(e, RSF_REG_INT_STATUS, 32'h7FF);

    // The boundary stays where the grid puts it, whatever the pulse does
    pin = tb_top.h.pulse.next_pulse;
    boundary = base_cycle[victim] +
        ((pin - base_cycle[victim] + RSF_SF_CYCLES / 2) / RSF_SF_CYCLES) * RSF_SF_CYCLES;
    tb_top.h.pulse.next_pulse += SHIFT[phase];
    clear_logs();
    pulses = tb_top.h.pulse.count;
    while (tb_top.h.pulse.count == pulses) tb_top.h.wait_cycles(1);

    // The pulses after it are on the grid again
    tb_top.h.pulse.next_pulse -= SHIFT[phase];
    $display("armed pulse %0d cycle off at cycle %0d, expected boundary in cycle %0d", SHIFT[phase],
             tb_top.h.cycle, boundary);
    tb_top.h.wait_cycles(AFTER_CYCLES);

    // An endpoint loaded in an earlier phase is left out, so each phase is judged on its own
    for (int e = 0; e < TB_NUM_EP; e++) begin
      string what = $sformatf("before the pulse %0d cycle off", SHIFT[phase]);
      if (loaded[e] && e != victim) continue;
      checked = check_cells(e, 0, boundary - GUARD, what);
      if (e == victim) begin
        base_cycle[e] = boundary;
        base_value[e] = LOAD[phase];
        loaded[e] = 1;
      end
      what = $sformatf("after the pulse %0d cycle off", SHIFT[phase]);
      checked = check_cells(e, boundary + GUARD, tb_top.h.cycle, what);
      if (checked < MIN_CELLS)
        tb_top.h.sb.error($sformatf("ep%0d: only %0d keepalives after the boundary to check", e, checked));
      tb_top.h.read_reg(e, RSF_REG_INT_STATUS, value);
      if (value[RSF_INT_PULSE_OFFGRID] || value[RSF_INT_PULSE_MISSING])
        tb_top.h.sb.error($sformatf("ep%0d: INT_STATUS %08x after a pulse %0d cycle off", e, value,
                                    SHIFT[phase]));
      tb_top.h.read_reg(e, RSF_REG_STATUS, value);
      if (!value[RSF_STATUS_LOCKED]) tb_top.h.sb.error($sformatf("ep%0d lost the lock", e));
      check_now(e);
    end
    tb_top.h.read_reg(victim, RSF_REG_TB_CTRL, value);
    if (value[RSF_TB_CTRL_ARM])
      tb_top.h.sb.error($sformatf("ep%0d: TB_CTRL.ARM still set after the pulse", victim));
  endtask

  initial if (tb_top.h.selected("top_armed_load_grid")) begin
    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 400_000;
    tb_top.h.bring_up();
    for (int e = 0; e < TB_NUM_EP; e++)
    tb_top.h.queue_random(e, 200, RSF_MIN_PKT_BYTES, 1500, 16'hF, 4'hF);
    for (int p = 0; p < TB_NUM_PLANES; p++) tb_top.h.plane[p].log_headers = 1;
    lock();
    learn_lock();

    for (int phase = 0; phase < NUM_PHASES; phase++) armed_phase(phase);

    tb_top.h.wait_quiescent(200_000, 2 * tb_top.h.cfg.refresh + 512);
    tb_top.h.final_checks(1, 1);
    tb_top.h.finish("top_armed_load_grid");
  end
endmodule
