// Early pulses of 21 to 1,500 cycles under dense scheduled traffic, so that late drops at arrival
// and at a release queue head meet in one cycle

module tb_rob_late_double;
  import rsf_tb_pkg::*;

  task automatic wait_pulse();
    longint pulses = tb_top.h.pulse.count;
    while (tb_top.h.pulse.count == pulses) tb_top.h.wait_cycles(1);
    tb_top.h.wait_cycles(64);
  endtask

  function automatic int late_predicted();
    int total = 0;
    for (int e = 0; e < TB_NUM_EP; e++) total += tb_top.env.predicted(e, RSF_DROP_SCHED_LATE);
    return total;
  endfunction

  // A VOQ named in the same slot on every plane skips the slots that start within 8 cycles of its
  // last cell, so this calendar carries one cell per 24 cycles. One scheduled packet per 32 cycles
  // stays below that, and the VOQ never reaches its cap.
  localparam int SCHED_GAP = 32;

  // Endpoints send to their partner only, single-cell scheduled packets in 4 of every 8 slots
  initial
    if (tb_top.h.selected("rob_late_double")) begin
      int steps[6];
      longint stop;
      int late_before;
      bit [31:0] status;

      steps = '{21, 40, 100, 300, 700, 1_500};
      tb_top.h.wait_cycles(1);
      tb_top.h.cfg.watchdog_cycles = 700_000;
      tb_top.env.delay = 1_024;
      tb_top.env.skew_planes(40);
      for (int e = 0; e < TB_NUM_EP; e++)
      for (int p = 0; p < TB_NUM_PLANES; p++)
      for (int s = 0; s < RSF_SLOTS; s++)
      if (s % 8 < 4)
        tb_top.env.wanted[e].entry[p][s] = tb_top.env.entry(e ^ 1, tb_top.env.SCHED_CLASS);
      tb_top.env.setup();
      for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.write_reg(e, RSF_REG_INT_STATUS, 32'h7FF);

      stop = tb_top.h.cycle + ($size(steps) + 2) * RSF_SF_CYCLES;
      for (int e = 0; e < TB_NUM_EP; e++) begin
        automatic int ep = e;
        fork
          tb_top.env.feed(ep, stop, 16'h1 << (ep ^ 1), RSF_MIN_PKT_BYTES, 1500, 16'h1 << (ep ^ 1),
                          90, SCHED_GAP, 1);
        join_none
      end

      // every early pulse steps the timebase forward over cells that are due or in flight
      foreach (steps[index]) begin
        late_before = late_predicted();
        tb_top.env.wait_mid_superframe();
        tb_top.h.pulse.next_pulse -= steps[index];
        wait_pulse();
        for (int e = 0; e < TB_NUM_EP; e++) begin
          tb_top.h.read_reg(e, RSF_REG_INT_STATUS, status);
          if (!status[RSF_INT_PULSE_OFFGRID])
            tb_top.h.sb.error($sformatf(
                              "ep%0d: a pulse %0d cycles early not reported", e, steps[index]));
          tb_top.h.write_reg(e, RSF_REG_INT_STATUS, status);
        end
        $display("pulse %0d cycles early at cycle %0d, %0d cells late", steps[index],
                 tb_top.h.cycle, late_predicted() - late_before);
      end
      if (late_predicted() == 0) tb_top.h.sb.error("no scheduled cell was stepped over");
      wait fork;
      tb_top.env.drain();
      tb_top.env.close("rob_late_double", 1, 500);
    end
endmodule
