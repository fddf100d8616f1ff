// Power-up latent-fault test of one endpoint, then clean operation after its reset

module tb_top_latent;
  import rsf_tb_pkg::*;

  localparam int VICTIM = 0;
  localparam int TV_PERIOD = 64;
  localparam int LATENT_CYCLES = 6_000;
  localparam int CLEAN_CYCLES = 6_000;
  localparam int RESET_CYCLES = 40;
  localparam int PACKETS = 40;
  localparam int NUM_REQUIRED = 4;
  localparam bit [15:0] ALL_EP = 16'hF;
  localparam bit [3:0] ALL_CLASSES = 4'b0011;

  int errors = 0;
  bit watch_clean = 0;
  longint clean_fault_cycles = 0;

  // Classes the latent input must reach, SECDED counting either ECC flag
  localparam string REQUIRED_NAME[NUM_REQUIRED] = '{"parity", "test vector", "SECDED", "CRC"};
  localparam bit [RSF_CHK_W-1:0] REQUIRED_MASK[NUM_REQUIRED] = '{
      RSF_CHK_W'(1) << RSF_CHK_PARITY,
      RSF_CHK_W'(1) << RSF_CHK_TVEC,
      (RSF_CHK_W'(1) << RSF_CHK_ECC1) | (RSF_CHK_W'(1) << RSF_CHK_ECC2),
      RSF_CHK_W'(1) << RSF_CHK_CRC
  };
  localparam string CLASS_NAME[RSF_CHK_W] = '{
      "parity",
      "fsm",
      "tvec",
      "relcmp",
      "ecc1",
      "ecc2",
      "crc"
  };

  always @(posedge tb_top.h.clk) if (watch_clean && tb_top.h.fault[VICTIM]) clean_fault_cycles++;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR [%0t] %s", $time, msg);
  endfunction

  function automatic bit [RSF_CHK_W-1:0] unit_flags(bit [63:0] status, int unit);
    return status[unit*RSF_CHK_W+:RSF_CHK_W];
  endfunction

  task automatic start_traffic();
    for (int e = 0; e < TB_NUM_EP; e++)
      tb_top.h.queue_random(e, PACKETS, RSF_MIN_PKT_BYTES, 600, ALL_EP, ALL_CLASSES);
  endtask

  // Enable, letting the grid boundary apply the commit first
  task automatic enable_after_pulse(int ep, bit fail_silent);
    longint pulses = tb_top.h.pulse.count;
    while (tb_top.h.pulse.count == pulses) tb_top.h.wait_cycles(1);
    tb_top.h.wait_cycles(8);
    tb_top.h.write_reg(ep, RSF_REG_CTRL, (1 << RSF_CTRL_ENABLE) | (fail_silent << RSF_CTRL_FAIL_SILENT));
  endtask

  task automatic check_latent();
    bit [63:0] status;
    bit [RSF_CHK_W-1:0] seen = '0;
    tb_top.h.read_fault_status(VICTIM, status);
    $display("latent: FAULT_STATUS %014x, fault %b", status, tb_top.h.fault[VICTIM]);
    for (int unit = 0; unit < RSF_NUM_UNITS; unit++) begin
      string fired = "";
      bit [RSF_CHK_W-1:0] flags = unit_flags(status, unit);
      seen |= flags;
      for (int chk = 0; chk < RSF_CHK_W; chk++)
      if (flags[chk]) fired = {fired, " ", CLASS_NAME[chk]};
      $display("latent: %s fired:%s", TB_UNIT_NAME[unit], fired == "" ? " none" : fired);
    end
    for (int n = 0; n < NUM_REQUIRED; n++)
      if ((seen & REQUIRED_MASK[n]) == 0)
        fail($sformatf("latent: no %s checker fired", REQUIRED_NAME[n]));
    if (!seen[RSF_CHK_FSM])
      $display("latent: fsm class not fired, the latent input does not reach it");
    if (!seen[RSF_CHK_RELCMP])
      $display("latent: relcmp class not fired, the latent input does not reach it");
    if (!tb_top.h.fault[VICTIM]) fail("latent: fault output low");
  endtask

  task automatic check_clean(string when);
    bit [63:0] status;
    tb_top.h.read_fault_status(VICTIM, status);
    if (status != 0) fail($sformatf("%s: FAULT_STATUS %014x after reset", when, status));
    if (tb_top.h.fault[VICTIM]) fail($sformatf("%s: fault output high", when));
  endtask

  initial if (tb_top.h.selected("top_latent")) begin
    int base_errors;
    bit [31:0] pkts_in;
    bit [31:0] pkts_out;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 200_000;
    tb_top.h.cfg.latent_fault[VICTIM] = 1;
    while (tb_top.h.cycle < 16) tb_top.h.wait_cycles(1);

    // Peers come up normally, the victim with fail-silent off so its checkers keep seeing traffic
    for (int p = 0; p < TB_NUM_PLANES; p++) tb_top.h.plane[p].ka_timeout = tb_top.h.cfg.ka_timeout;
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.configure(e, tb_top.h.cfg.plane_mask);
    tb_top.h.write_reg(VICTIM, RSF_REG_TV_PERIOD, TV_PERIOD);
    for (int e = 0; e < TB_NUM_EP; e++)
    tb_top.h.write_reg(e, RSF_REG_CTRL, (1 << RSF_CTRL_ENABLE) | ((e != VICTIM) << RSF_CTRL_FAIL_SILENT));
    tb_top.h.pulse.start(tb_top.h.cycle + 20);
    tb_top.h.wait_cycles(RSF_DEF_QUIET);
    start_traffic();
    tb_top.h.wait_cycles(LATENT_CYCLES);
    check_latent();

    // Reset the victim with the latent input low
    tb_top.h.cfg.latent_fault[VICTIM]  = 0;
    tb_top.h.resets.release_at[VICTIM] = tb_top.h.cycle + RESET_CYCLES;
    tb_top.h.wait_cycles(RESET_CYCLES + 2);
    watch_clean = 1;
    check_clean("after reset");
    tb_top.h.configure(VICTIM, tb_top.h.cfg.plane_mask);
    tb_top.h.write_reg(VICTIM, RSF_REG_TV_PERIOD, TV_PERIOD);
    enable_after_pulse(VICTIM, 1'b1);
    base_errors = tb_top.h.sb.errors;
    tb_top.h.wait_planes(VICTIM, tb_top.h.cfg.plane_mask, 20_000);

    // The victim stays down for longer than four refresh periods while it
    // waits for the grid pulse, so its peers count it lost and flush every
    // packet for it until they accept one of its control cells. We wait one
    // refresh period, within which each peer gets one, before the traffic.
    tb_top.h.wait_cycles(tb_top.h.cfg.refresh + 512);

    // Clean traffic through the victim, scored by the harness
    start_traffic();
    tb_top.h.wait_cycles(CLEAN_CYCLES);
    tb_top.h.wait_quiescent(100_000, 2 * tb_top.h.cfg.refresh + 512);
    check_clean("clean run");
    tb_top.h.read_reg(VICTIM, RSF_REG_PKTS_IN, pkts_in);
    tb_top.h.read_reg(VICTIM, RSF_REG_PKTS_OUT, pkts_out);
    $display("clean run: victim took %0d packets in and delivered %0d, %0d cycles", pkts_in,
             pkts_out, tb_top.h.cycle);
    if (pkts_in == 0 || pkts_out == 0) fail("clean run: no traffic through the victim");
    if (clean_fault_cycles != 0)
      fail($sformatf("clean run: fault high for %0d cycles", clean_fault_cycles));
    if (tb_top.h.sb.errors != base_errors)
      fail($sformatf("clean run: %0d scoreboard errors", tb_top.h.sb.errors - base_errors));

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end
endmodule
