// Link credit counts saturate at two, a down plane clears them, and receivers advertise again while it stays down

module tb_top_plane_link_credit_restart;
  import rsf_tb_pkg::*;

  localparam int VICTIM = 0;
  localparam int PLANE = 3;
  localparam int EXTRA_PULSES = 5;
  localparam int HOLD_CYCLES = 500;
  localparam int DOWN_PERIODS = 6;
  localparam int BURST_GAP = 8;
  localparam int PERIOD_SLACK = 40;
  localparam int DOWN_SLACK = 2;

  // Last cycle each endpoint saw a beat on the plane and last cycle its link credit count was not
  // zero. The plane can go down KA_TIMEOUT cycles after the earlier of the two, and that can be
  // before the kill when the input was already idle.
  bit watching;
  longint last_rx[TB_NUM_EP];
  longint last_credit[TB_NUM_EP];

  task automatic watch_plane();
    while (watching) begin
      @(posedge tb_top.h.clk);
      for (int e = 0; e < TB_NUM_EP; e++) begin
        if (tb_top.h.pl_rx_valid[e][PLANE] === 1'b1) last_rx[e] = tb_top.h.cycle;
        if (tb_top.h.plane[PLANE].in_credit[e] != 0) last_credit[e] = tb_top.h.cycle;
      end
    end
  endtask

  // A burst is a run of credit pulses no more than BURST_GAP cycles apart
  function automatic void bursts(input longint times[$], input longint first, input longint last,
                                 output longint starts[$], output int sizes[$]);
    starts.delete();
    sizes.delete();
    foreach (times[i]) begin
      if (times[i] < first || times[i] > last) continue;
      if (starts.size() != 0 && times[i] - times[i-1] <= BURST_GAP && times[i-1] >= first)
        sizes[sizes.size()-1]++;
      else begin
        starts.push_back(times[i]);
        sizes.push_back(1);
      end
    end
  endfunction

  initial if (tb_top.h.selected("top_plane_link_credit_restart")) begin
    longint start;
    longint taken;
    longint kill_time;
    longint down_seen;
    longint revive_time;
    longint cells_before;
    int ka_timeout;
    bit [31:0] value;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 500_000;
    ka_timeout = tb_top.h.cfg.ka_timeout;
    tb_top.h.bring_up();
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.write_reg(e, RSF_REG_INT_STATUS, '1);
    watching = 1;
    fork
      tb_top.h.keep_loaded(16'hF, 6, 4'hF);
      watch_plane();
    join_none
    tb_top.h.wait_cycles(3_000);

    // Saturation: with its count used up, the victim gets five pulses and may start two cells
    tb_top.h.plane[PLANE].credit_hold[VICTIM] = 1;
    start = tb_top.h.cycle;
    while (tb_top.h.plane[PLANE].in_credit[VICTIM] != 0 && tb_top.h.cycle - start < 400)
      tb_top.h.wait_cycles(1);
    if (tb_top.h.plane[PLANE].in_credit[VICTIM] != 0)
      tb_top.h.sb.error($sformatf("ep%0d did not use its link credits on plane %0d in 400 cycles",
                                  VICTIM, PLANE));
    tb_top.h.wait_cycles(4);
    taken = tb_top.h.plane[PLANE].cells_started[VICTIM];
    tb_top.h.plane[PLANE].extra_credits[VICTIM] = EXTRA_PULSES;
    tb_top.h.wait_cycles(HOLD_CYCLES);
    taken = tb_top.h.plane[PLANE].cells_started[VICTIM] - taken;
    $display("ep%0d started %0d cells on plane %0d after %0d credit pulses at cycle %0d", VICTIM,
             taken, PLANE, EXTRA_PULSES, tb_top.h.cycle - HOLD_CYCLES);
    if (taken != RSF_RX_BUF_CELLS)
      tb_top.h.sb.error($sformatf("ep%0d started %0d cells on %0d credit pulses, the count saturates at %0d",
                                  VICTIM, taken, EXTRA_PULSES, RSF_RX_BUF_CELLS));
    tb_top.h.plane[PLANE].credit_hold[VICTIM] = 0;
    tb_top.h.wait_cycles(2_000);
    tb_top.h.read_reg(VICTIM, RSF_REG_INT_STATUS, value);
    if (value[RSF_INT_PLANE_DOWN])
      tb_top.h.sb.error($sformatf("ep%0d: plane went down during a hold shorter than KA_TIMEOUT", VICTIM));

    // The plane dies and stays down for several keepalive timeouts
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.plane[PLANE].rx_credit_times[e].delete();
    tb_top.h.plane[PLANE].log_rx_credit = 1;
    tb_top.h.plane[PLANE].kill();
    kill_time = tb_top.h.cycle;
    $display("plane %0d killed at cycle %0d", PLANE, kill_time);

    // Every endpoint takes it down and so has no credit left for it. The model zeroes its count, so
    // a cell started before new credits come is reported.
    down_seen = 0;
    for (int e = 0; e < TB_NUM_EP; e++) begin
      start = tb_top.h.cycle;
      do begin
        tb_top.h.wait_cycles(16);
        tb_top.h.read_reg(e, RSF_REG_STATUS, value);
      end while (value[RSF_STATUS_PLANE_UP_LO+PLANE] && tb_top.h.cycle - kill_time < 2 * ka_timeout);
      if (value[RSF_STATUS_PLANE_UP_LO+PLANE])
        tb_top.h.sb.error($sformatf("ep%0d: plane %0d still up %0d cycles after it died", e, PLANE,
                                    tb_top.h.cycle - kill_time));
      tb_top.h.plane[PLANE].in_credit[e] = 0;
      if (tb_top.h.cycle > down_seen) down_seen = tb_top.h.cycle;
    end
    $display("plane %0d down on every endpoint by cycle %0d", PLANE, down_seen);
    while (tb_top.h.cycle < kill_time + DOWN_PERIODS * ka_timeout) tb_top.h.wait_cycles(1);
    revive_time = tb_top.h.cycle;
    watching = 0;

    // Two pulses each time the input has been silent for KA_TIMEOUT, and none before the plane went down
    for (int e = 0; e < TB_NUM_EP; e++) begin
      longint starts[$];
      int sizes[$];
      automatic string seen = "";
      automatic longint silent_from = last_rx[e] < last_credit[e] ? last_rx[e] : last_credit[e];
      bursts(tb_top.h.plane[PLANE].rx_credit_times[e], kill_time + 64, revive_time, starts, sizes);
      foreach (starts[i]) seen = {seen, $sformatf(" %0d(%0d)", starts[i] - kill_time, sizes[i])};
      $display("ep%0d: credit bursts on plane %0d at cycles after the kill (pulses):%s", e, PLANE, seen);
      $display("ep%0d: last beat received %0d and last link credit held %0d cycles after the kill", e,
               last_rx[e] - kill_time, last_credit[e] - kill_time);
      if (starts.size() < DOWN_PERIODS - 2 || starts.size() > DOWN_PERIODS)
        tb_top.h.sb.error($sformatf("ep%0d: %0d credit advertisements in %0d cycles down, KA_TIMEOUT %0d",
                                    e, starts.size(), revive_time - kill_time, ka_timeout));
      foreach (starts[i]) begin
        if (sizes[i] != RSF_RX_BUF_CELLS) begin
          automatic string cycles = "";
          foreach (tb_top.h.plane[PLANE].rx_credit_times[e][k])
          if (tb_top.h.plane[PLANE].rx_credit_times[e][k] >= starts[i] &&
              tb_top.h.plane[PLANE].rx_credit_times[e][k] < starts[i] + 4 * BURST_GAP)
            cycles = {cycles, $sformatf(" %0d", tb_top.h.plane[PLANE].rx_credit_times[e][k] - kill_time)};
          tb_top.h.sb.error($sformatf("ep%0d: advertisement %0d has %0d pulses, at cycles%s after the kill",
                                      e, i, sizes[i], cycles));
        end
        if (starts[i] < silent_from + ka_timeout - DOWN_SLACK)
          tb_top.h.sb.error($sformatf(
                            "ep%0d: credit pulses %0d cycles after the kill, before the plane can be down (input and link credit idle from %0d)",
                            e, starts[i] - kill_time, silent_from - kill_time));
        if (i > 0 && (starts[i] - starts[i-1] < ka_timeout ||
                      starts[i] - starts[i-1] > ka_timeout + PERIOD_SLACK))
          tb_top.h.sb.error($sformatf("ep%0d: advertisements %0d cycles apart, KA_TIMEOUT %0d", e,
                                      starts[i] - starts[i-1], ka_timeout));
      end
    end

    // Back without a reset, and carrying data again
    cells_before = tb_top.h.plane[PLANE].data_in_cells;
    tb_top.h.plane[PLANE].log_rx_credit = 0;
    tb_top.h.plane[PLANE].revive();
    $display("plane %0d revived at cycle %0d", PLANE, revive_time);
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.wait_planes(e, 4'hF, 20_000);
    tb_top.h.wait_cycles(4_000);
    if (tb_top.h.plane[PLANE].data_in_cells == cells_before)
      tb_top.h.sb.error($sformatf("plane %0d carried no data cell after it came back", PLANE));
    for (int e = 0; e < TB_NUM_EP; e++) begin
      tb_top.h.read_reg(e, RSF_REG_INT_STATUS, value);
      if (!value[RSF_INT_PLANE_DOWN] || !value[RSF_INT_PLANE_UP])
        tb_top.h.sb.error($sformatf("ep%0d: INT_STATUS %08x, want PLANE_DOWN and PLANE_UP", e, value));
    end

    tb_top.h.load_on = 0;
    tb_top.h.wait_quiescent(300_000, 2 * tb_top.h.cfg.refresh + 512);
    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_plane_link_credit_restart");
  end
endmodule
