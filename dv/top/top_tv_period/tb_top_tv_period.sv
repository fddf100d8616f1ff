// Stuck comparator outputs found by the paced test vectors, and never with TV_PERIOD at 0

`define TV_STICK(path) \
  begin \
    force path.diff = '1; \
    force path.a_behind_b = 1'b1; \
    force path.equal = 1'b1; \
  end

`define TV_UNSTICK(path) \
  begin \
    release path.diff; \
    release path.a_behind_b; \
    release path.equal; \
  end

module tb_top_tv_period;
  import rsf_tb_pkg::*;

  localparam int VICTIM = 0;
  localparam int SETTLE_CYCLES = 200;
  localparam int STOP_CYCLES = 2 * RSF_DEF_TV_PERIOD;
  localparam int PERIOD = 64;
  localparam int VECTORS = 16;
  localparam int POLL = 4;

  // A request waits for the checker's next idle cycle, the flag follows two
  // cycles after the failing test and the sticky bit one more. We allow a
  // small margin on top of a full pass for that and for the polling reads.
  localparam int MARGIN = 64;
  localparam int FIND_LIMIT = VECTORS * PERIOD + MARGIN;

  // One sequence comparator stuck in each unit that holds them (Safety
  // mechanisms, Checkers table). Equal and behind together match no vector.
  localparam int NUM_STUCK = 3;
  localparam int STUCK_UNIT[NUM_STUCK] = '{2, 4, 5};
  localparam bit [RSF_NUM_UNITS-1:0] STUCK_MASK = 8'b0011_0100;

  int errors = 0;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR [%0t] %s", $time, msg);
  endfunction

  function automatic bit [RSF_NUM_UNITS-1:0] tvec_units(bit [63:0] status);
    bit [RSF_NUM_UNITS-1:0] units;
    for (int unit = 0; unit < RSF_NUM_UNITS; unit++)
      units[unit] = status[RSF_CHK_W * unit + RSF_CHK_TVEC];
    return units;
  endfunction

  function automatic string unit_list(bit [RSF_NUM_UNITS-1:0] units);
    string text = "";
    for (int unit = 0; unit < RSF_NUM_UNITS; unit++)
      if (units[unit]) text = {text, " ", TB_UNIT_NAME[unit]};
    return text == "" ? " none" : text;
  endfunction

  task automatic stick_all();
    `TV_STICK(tb_top.h.g_ep[VICTIM].u_dut.u_crd.u_dst.g_win[3].u_word.u_held_cmp)
    `TV_STICK(tb_top.h.g_ep[VICTIM].u_dut.u_rob.u_pipe.u_next.g_cmp[3].u_cmp)
    `TV_STICK(tb_top.h.g_ep[VICTIM].u_dut.u_rsm.u_sched.u_seq_cmp)
  endtask

  task automatic unstick_all();
    `TV_UNSTICK(tb_top.h.g_ep[VICTIM].u_dut.u_crd.u_dst.g_win[3].u_word.u_held_cmp)
    `TV_UNSTICK(tb_top.h.g_ep[VICTIM].u_dut.u_rob.u_pipe.u_next.g_cmp[3].u_cmp)
    `TV_UNSTICK(tb_top.h.g_ep[VICTIM].u_dut.u_rsm.u_sched.u_seq_cmp)
  endtask

  initial if (tb_top.h.selected("top_tv_period")) begin
    bit [63:0] status;
    bit [31:0] period;
    bit [RSF_NUM_UNITS-1:0] seen;
    bit [RSF_NUM_UNITS-1:0] now_set;
    longint first_seen[RSF_NUM_UNITS];
    longint start;

    seen = '0;
    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 60_000;
    while (tb_top.h.cycle < 16) tb_top.h.wait_cycles(1);

    // Stop the requests before the first default period ends
    tb_top.h.write_reg(VICTIM, RSF_REG_TV_PERIOD, 0);
    tb_top.h.read_reg(VICTIM, RSF_REG_TV_PERIOD, period);
    if (period != 0) fail($sformatf("TV_PERIOD reads %0d after writing 0", period));
    for (int p = 0; p < TB_NUM_PLANES; p++) tb_top.h.plane[p].ka_timeout = tb_top.h.cfg.ka_timeout;
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.configure(e, tb_top.h.cfg.plane_mask);
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.enable(e);
    tb_top.h.pulse.start(tb_top.h.cycle + 20);
    tb_top.h.wait_cycles(SETTLE_CYCLES);
    tb_top.h.read_fault_status(VICTIM, status);
    if (status != 0) fail($sformatf("FAULT_STATUS %014x before the stuck outputs", status));

    // Stopped: nothing tests the stuck comparators
    //
    // The bound checkers stay off from here to the end, because they flag the
    // stuck outputs and, later, the failed vectors that this test wants.
    $assertoff;
    stick_all();
    tb_top.h.wait_cycles(STOP_CYCLES);
    tb_top.h.read_fault_status(VICTIM, status);
    $display("stopped: FAULT_STATUS %014x at cycle %0d, TVEC in%s", status, tb_top.h.cycle,
             unit_list(tvec_units(status)));
    if (tvec_units(status) != 0)
      fail($sformatf("stopped: TVEC set in%s with TV_PERIOD 0", unit_list(tvec_units(status))));
    if (tb_top.h.fault[VICTIM]) fail("stopped: fault output high with TV_PERIOD 0");

    // Paced: each stuck comparator must be found within one pass of the vectors
    tb_top.h.write_reg(VICTIM, RSF_REG_TV_PERIOD, PERIOD);
    start = tb_top.h.cycle;
    do begin
      tb_top.h.wait_cycles(POLL);
      tb_top.h.read_fault_status(VICTIM, status);
      now_set = tvec_units(status);
      for (int unit = 0; unit < RSF_NUM_UNITS; unit++)
        if (now_set[unit] && !seen[unit]) first_seen[unit] = tb_top.h.cycle - start;
      seen = now_set;
    end while ((seen & STUCK_MASK) != STUCK_MASK && tb_top.h.cycle - start <= FIND_LIMIT);
    unstick_all();

    $display("paced: FAULT_STATUS %014x, TVEC in%s", status, unit_list(seen));
    for (int n = 0; n < NUM_STUCK; n++) begin
      automatic int unit = STUCK_UNIT[n];
      if (seen[unit]) $display("paced: %s TVEC seen %0d cycles after the write", TB_UNIT_NAME[unit], first_seen[unit]);
      else fail($sformatf("paced: %s TVEC still clear %0d cycles after the write, limit %0d",
                          TB_UNIT_NAME[unit], tb_top.h.cycle - start, FIND_LIMIT));
    end
    if ((seen & ~STUCK_MASK) != 0) fail($sformatf("paced: TVEC also set in%s", unit_list(seen & ~STUCK_MASK)));
    if ((seen & STUCK_MASK) != 0 && !tb_top.h.fault[VICTIM]) fail("paced: TVEC set but fault output low");

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end
endmodule
