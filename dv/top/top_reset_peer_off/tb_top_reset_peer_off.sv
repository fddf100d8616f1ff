// An endpoint restarts while one peer is not enabled at it, and must be taken as restarted once the peer is enabled again

module tb_top_reset_peer_off;
  import rsf_tb_pkg::*;

  localparam int SOURCE = 0;
  localparam int PEER = 1;
  localparam int SOURCE_REFRESH = 983;
  localparam int PEER_REFRESH = 1_109;
  localparam int OTHER_REFRESH = 983;
  localparam int TICK_OFFSET = 63;
  localparam int LOSS_TICKS = 6;
  localparam int MIN_LEN = 64;
  localparam int MAX_LEN = 1_024;
  localparam int PORT_DEPTH = 2;
  localparam int FEED_GAP = 64;
  localparam int RESET_CYCLES = 40;
  localparam int ACT_MARGIN = 64;
  localparam int POLL = 24;
  localparam bit [31:0] ALL_PEERS = (1 << TB_NUM_EP) - 1;

  // A control cell is judged less than this many cycles after its last beat, because the plane
  // receive buffers are drained round robin
  localparam int ORDER_WINDOW = 72;

  // Latency spread and cell spacing on top of the loss ticks
  localparam int LOSS_GUARD = 600;

  localparam int OFF_AFTER_QUIET_LONG = 1_500;
  localparam int OFF_AFTER_QUIET_SHORT = 200;
  localparam int SERVE_LIMIT = 30_000;
  localparam int DELIVER_LIMIT = 60_000;
  localparam int CAPTURE = 2_000;
  localparam int EDGE = 64;

  bit feeding;
  bit split_forward;
  bit split_backward;
  bit strict_forward;
  rsf_packet given[$];
  rsf_packet after_set[$];

  function automatic bit between(rsf_packet p);
    return (p.src == SOURCE && p.dst == PEER) || (p.src == PEER && p.dst == SOURCE);
  endfunction

  // Traffic to every peer in every credit class, the pair held back while split
  task automatic feed();
    while (feeding) begin
      for (int e = 0; e < TB_NUM_EP; e++)
      while (tb_top.h.drv[e].queue.size() < PORT_DEPTH) begin
        int dst;
        rsf_packet p;
        do dst = $urandom_range(TB_NUM_EP - 1);
        while (dst == e || (split_forward && e == SOURCE && dst == PEER) ||
               (split_backward && e == PEER && dst == SOURCE));
        p = tb_top.h.drv[e].send(dst, $urandom_range(RSF_NUM_CLASSES - 1),
                                 $urandom_range(MAX_LEN, MIN_LEN));
        given.push_back(p);
        if (strict_forward && p.src == SOURCE && p.dst == PEER) after_set.push_back(p);
      end
      tb_top.h.wait_cycles(FEED_GAP);
    end
  endtask

  initial begin
    wait (feeding);
    feed();
  end

  // Packets between the pair that are queued or on the wire when the bit is cleared may be refused,
  // flushed or delivered
  function automatic void loosen_pair(string why);
    foreach (given[i])
    if (between(given[i]) && given[i].deliver_time == 0 && !given[i].must_lose) begin
      given[i].may_lose = 1;
      given[i].loss_reason = why;
    end
  endfunction

  // A restart by CTRL.ENABLE renumbers the source's flows and drops what it had started, as a
  // reset does. Packets to and from it are taken as either fate here.
  function automatic void restart_source_model();
    foreach (given[i])
    if ((given[i].src == SOURCE || given[i].dst == SOURCE) && given[i].deliver_time == 0 &&
        !given[i].must_lose) begin
      given[i].may_lose = 1;
      given[i].loss_reason = "taken before CTRL.ENABLE was cleared";
    end
    for (int peer = 0; peer < TB_NUM_EP; peer++) begin
      tb_top.h.model.ctl_seq_valid[SOURCE][peer] = 0;
      for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
        tb_top.h.model.forget_flow(rsf_flow(SOURCE, peer, c));
        tb_top.h.model.forget_flow(rsf_flow(peer, SOURCE, c));
      end
    end
  endfunction

  function automatic longint last_control_at_peer();
    longint last = -1;
    foreach (tb_top.h.model.ctl_log[PEER][SOURCE][i])
    if (tb_top.h.model.ctl_log[PEER][SOURCE][i].start > last)
      last = tb_top.h.model.ctl_log[PEER][SOURCE][i].start;
    return last;
  endfunction

  task automatic program_source(bit [31:0] peer_en);
    tb_top.h.configure(SOURCE, tb_top.h.cfg.plane_mask);
    tb_top.h.write_reg(SOURCE, RSF_REG_PEER_EN, peer_en);
    tb_top.h.write_reg(SOURCE, RSF_REG_REFRESH, SOURCE_REFRESH);
  endtask

  task automatic wait_quiet_end(output longint quiet_end);
    bit [31:0] status;
    longint start = tb_top.h.cycle;
    do begin
      tb_top.h.wait_cycles(POLL);
      tb_top.h.read_reg(SOURCE, RSF_REG_STATUS, status);
    end while (status[RSF_STATUS_QUIET] && tb_top.h.cycle - start < 20_000);
    quiet_end = tb_top.h.cycle;
    if (status[RSF_STATUS_QUIET])
      tb_top.h.sb.error($sformatf("ep%0d still quiet %0d cycles after enable", SOURCE,
                                  tb_top.h.cycle - start));
  endtask

  // The receiver counts every control cell it drops as stale in CTL_STALE, and nothing else can
  // drop our control cells at the peer while it serves us and is not quiet. So once more of our
  // cells have surely been judged there than CTL_STALE has grown, one of them was accepted.
  // Only cells whose judging window closed before the read started are counted.
  task automatic wait_accepted(longint set_at, int stale_base, output longint accepted_at);
    int stale;
    accepted_at = -1;
    while (accepted_at < 0 && tb_top.h.cycle - set_at < SERVE_LIMIT) begin
      longint read_at = tb_top.h.cycle;
      int judged = 0;
      tb_top.h.read_drop(PEER, RSF_DROP_CTL_STALE, stale);
      foreach (tb_top.h.model.ctl_log[PEER][SOURCE][i]) begin
        longint start = tb_top.h.model.ctl_log[PEER][SOURCE][i].start;
        if (start > set_at && start + RSF_CELL_BEATS + ORDER_WINDOW <= read_at) judged++;
      end
      if (judged > stale - stale_base) accepted_at = read_at;
      else tb_top.h.wait_cycles(POLL);
    end
  endtask

  // Our normal cells that the peer may judge inside its hold-off after the first announcement,
  // which lasts 8 to 9 ticks of its own QUIET / 16
  function automatic void stale_bound(longint set_at, output int low, output int high,
                                      output longint announced);
    int tick = RSF_DEF_QUIET / 16;
    announced = -1;
    low = 0;
    high = 0;
    foreach (tb_top.h.model.ctl_log[PEER][SOURCE][i])
    if (tb_top.h.model.ctl_log[PEER][SOURCE][i].start > set_at &&
        tb_top.h.model.ctl_log[PEER][SOURCE][i].restart && announced < 0)
      announced = tb_top.h.model.ctl_log[PEER][SOURCE][i].start;
    if (announced < 0) return;
    foreach (tb_top.h.model.ctl_log[PEER][SOURCE][i]) begin
      longint start = tb_top.h.model.ctl_log[PEER][SOURCE][i].start;
      if (start <= set_at || tb_top.h.model.ctl_log[PEER][SOURCE][i].restart) continue;
      if (start + RSF_CELL_BEATS + ORDER_WINDOW >= announced &&
          start + RSF_CELL_BEATS <= announced + 9 * tick + ORDER_WINDOW)
        high++;
      if (start > announced + ORDER_WINDOW &&
          start + RSF_CELL_BEATS + ORDER_WINDOW < announced + 8 * tick)
        low++;
    end
  endfunction

  // Cells reordered across planes are stale as well, so the whole count at the peer is judged
  // against every judging order and hold-off end the rules allow, over every cell it received.
  // Cells still inside their judging window at the read may count or not.
  task automatic check_stale(string name);
    rsf_ctl_arrival_t done[RSF_NUM_EP][$];
    rsf_ctl_arrival_t seen[RSF_NUM_EP][$];
    int peer_low[RSF_NUM_EP];
    int peer_high[RSF_NUM_EP];
    int low, high, unused, count;
    longint read_at = tb_top.h.cycle;
    rsf_ctl_stale_range bounds = new(RSF_DEF_QUIET);
    tb_top.h.read_drop(PEER, RSF_DROP_CTL_STALE, count);
    for (int q = 0; q < TB_NUM_EP; q++)
    foreach (tb_top.h.model.ctl_log[PEER][q][i]) begin
      rsf_ctl_arrival_t arrival = tb_top.h.model.ctl_log[PEER][q][i];
      if (arrival.start + RSF_CELL_BEATS + ORDER_WINDOW <= read_at) done[q].push_back(arrival);
      if (arrival.start <= read_at) seen[q].push_back(arrival);
    end
    bounds.range(done, tb_top.h.model.quiet_from[PEER], tb_top.h.model.quiet_until[PEER], low,
                 unused, peer_low, peer_high);
    bounds = new(RSF_DEF_QUIET);
    bounds.range(seen, tb_top.h.model.quiet_from[PEER], tb_top.h.model.quiet_until[PEER], unused,
                 high, peer_low, peer_high);
    $display("phase %s: CTL_STALE at ep%0d is %0d, the rules allow %0d to %0d", name, PEER, count,
             low, high);
    if (count < low || count > high)
      tb_top.h.sb.error($sformatf("phase %s: CTL_STALE at ep%0d is %0d, the rules allow %0d to %0d",
                                  name, PEER, count, low, high));
  endtask

  // 0: reset after the peer counted us lost, 1: reset before it can, 2: restart by CTRL.ENABLE
  task automatic run_phase(int phase);
    string name = phase == 0 ? "A" : phase == 1 ? "B" : "C";
    longint clear_at, reset_at, release_at, quiet_end, set_at, accepted_at, announced;
    longint first_delivery = -1;
    longint worst_wait = 0;
    longint silent_from;
    longint start;
    int stale_base, stale_now, low, high;
    int missing = 0;
    bit tracked = 0;

    tb_top.h.wait_cycles($urandom_range(3_000, 1_500));

    // Clear
    split_forward = 1;
    split_backward = 1;
    tb_top.h.write_reg_at(SOURCE, RSF_REG_PEER_EN, ALL_PEERS & ~(32'h1 << PEER), clear_at);
    tb_top.h.model.src_refused[SOURCE][PEER] = 1;
    loosen_pair("between the pair when PEER_EN was cleared");
    tb_top.h.wait_cycles(400);
    silent_from = last_control_at_peer();
    if (phase != 1)
      tb_top.h.wait_cycles(silent_from + LOSS_TICKS * (PEER_REFRESH - TICK_OFFSET) + LOSS_GUARD -
                           tb_top.h.cycle);
    $display("phase %s: PEER_EN bit %0d cleared at ep%0d at cycle %0d, last control cell at ep%0d at %0d",
             name, PEER, SOURCE, clear_at, PEER, silent_from);

    // Restart
    reset_at = tb_top.h.cycle;
    if (phase == 2) begin
      tb_top.h.write_reg(SOURCE, RSF_REG_CTRL, 0);
      restart_source_model();
      for (int e = 0; e < TB_NUM_EP; e++) begin
        tb_top.h.model.free_mask[e][RSF_DROP_ING_FLUSH] = 1;
        for (int r = RSF_DROP_CTL_STALE; r < RSF_NUM_DROPS; r++) tb_top.h.model.free_mask[e][r] = 1;
      end
      tb_top.h.model.quiet[SOURCE] = 1;
      tb_top.h.wait_cycles(200);
    end else begin
      tb_top.h.reset_endpoint(SOURCE, RESET_CYCLES, release_at);
      while (tb_top.h.cycle <= release_at + 2) tb_top.h.wait_cycles(1);
      tb_top.h.model.src_refused[SOURCE][PEER] = 1;
    end
    fork
      begin
        tb_top.h.track_restart(SOURCE, reset_at, ACT_MARGIN, 200_000);
        tracked = 1;
      end
    join_none
    if (phase != 2) program_source(ALL_PEERS & ~(32'h1 << PEER));
    tb_top.h.enable(SOURCE);
    tb_top.h.wait_planes(SOURCE, tb_top.h.cfg.plane_mask, 20_000);
    wait_quiet_end(quiet_end);
    $display("phase %s: ep%0d restarted at cycle %0d, quiet period over by cycle %0d", name, SOURCE,
             reset_at, quiet_end);

    // Set again
    tb_top.h.wait_cycles(phase == 1 ? OFF_AFTER_QUIET_SHORT : OFF_AFTER_QUIET_LONG);
    tb_top.h.read_drop(PEER, RSF_DROP_CTL_STALE, stale_base);
    tb_top.h.write_reg_at(SOURCE, RSF_REG_PEER_EN, ALL_PEERS, set_at);
    tb_top.h.model.src_refused[SOURCE][PEER] = 0;
    if (phase == 1 && set_at > silent_from + (LOSS_TICKS - 1) * (PEER_REFRESH - TICK_OFFSET) - LOSS_GUARD)
      tb_top.h.sb.error($sformatf("phase B: bit set at cycle %0d, too late to keep ep%0d from counting ep%0d lost",
                                  set_at, PEER, SOURCE));
    after_set.delete();
    strict_forward = 1;
    split_forward = 0;
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      rsf_packet p = tb_top.h.drv[SOURCE].send(PEER, c, $urandom_range(MAX_LEN, MIN_LEN));
      given.push_back(p);
      after_set.push_back(p);
    end

    // Served again
    wait_accepted(set_at, stale_base, accepted_at);
    if (accepted_at < 0) begin
      tb_top.h.read_drop(PEER, RSF_DROP_CTL_STALE, stale_now);
      tb_top.h.sb.error($sformatf("phase %s: ep%0d accepted no control cell from ep%0d in %0d cycles after the bit was set at cycle %0d (CTL_STALE +%0d)",
                                  name, PEER, SOURCE, SERVE_LIMIT, set_at, stale_now - stale_base));
    end else begin
      $display("phase %s: ep%0d accepted a control cell from ep%0d %0d cycles after the bit was set",
               name, PEER, SOURCE, accepted_at - set_at);
      if (accepted_at - set_at > 2 * PEER_REFRESH + POLL + ORDER_WINDOW)
        tb_top.h.sb.error($sformatf("phase %s: the first accepted control cell came %0d cycles after the bit was set, more than two REFRESH periods of ep%0d (%0d)",
                                    name, accepted_at - set_at, PEER, 2 * PEER_REFRESH));
    end
    split_backward = 0;
    tb_top.h.wait_cycles(CAPTURE);
    strict_forward = 0;

    // Packets from the peer taken before it heard us may have been flushed while it counted us
    // lost. The restart tracking makes the unstarted ones required again, so they are loosened
    // once it is done.
    wait (tracked);
    foreach (given[i])
    if (given[i].src == PEER && given[i].dst == SOURCE && given[i].deliver_time == 0 &&
        given[i].accept_time <= accepted_at + EDGE && !given[i].must_lose) begin
      given[i].may_lose = 1;
      given[i].loss_reason = "queued at the peer while it may have counted us lost";
    end

    // Delivered
    start = tb_top.h.cycle;
    do begin
      tb_top.h.wait_cycles(256);
      missing = 0;
      foreach (after_set[i]) if (after_set[i].deliver_time == 0) missing++;
    end while (missing != 0 && tb_top.h.cycle - start < DELIVER_LIMIT);
    foreach (after_set[i]) begin
      longint wait_time;
      if (after_set[i].deliver_time == 0) continue;
      wait_time = after_set[i].deliver_time - after_set[i].accept_time;
      if (first_delivery < 0 || after_set[i].deliver_time < first_delivery)
        first_delivery = after_set[i].deliver_time;
      if (wait_time > worst_wait) worst_wait = wait_time;
    end
    $display("phase %s: %0d packets given for ep%0d after the set, %0d missing, first delivered %0d cycles after the set, worst wait %0d cycles",
             name, after_set.size(), PEER, missing, first_delivery < 0 ? -1 : first_delivery - set_at,
             worst_wait);
    if (missing != 0)
      tb_top.h.sb.error($sformatf("phase %s: %0d of %0d packets given for ep%0d after the set were not delivered in %0d cycles",
                                  name, missing, after_set.size(), PEER, DELIVER_LIMIT));

    // Stale count within the hold-off
    tb_top.h.read_drop(PEER, RSF_DROP_CTL_STALE, stale_now);
    stale_bound(set_at, low, high, announced);
    $display("phase %s: first announcement reached ep%0d at cycle %0d, CTL_STALE +%0d since the set, %0d to %0d of our normal cells reached it inside the hold-off",
             name, PEER, announced, stale_now - stale_base, low, high);
    if (announced < 0)
      tb_top.h.sb.error($sformatf("phase %s: no announcement from ep%0d reached ep%0d after the set", name,
                                  SOURCE, PEER));
    check_stale(name);
  endtask

  initial if (tb_top.h.selected("top_reset_peer_off")) begin
    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 600_000;
    tb_top.h.bring_up();
    for (int e = 0; e < TB_NUM_EP; e++) begin
      automatic int value = e == SOURCE ? SOURCE_REFRESH : e == PEER ? PEER_REFRESH : OTHER_REFRESH;
      tb_top.h.write_reg(e, RSF_REG_REFRESH, value);
      tb_top.h.model.free_mask[e][RSF_DROP_ING_FLUSH] = 1;
      tb_top.h.model.free_mask[e][RSF_DROP_ING_DEST] = 1;
      tb_top.h.model.free_mask[e][RSF_DROP_RX_SRC_DISABLED] = 1;
      for (int r = RSF_DROP_CTL_STALE; r < RSF_NUM_DROPS; r++) tb_top.h.model.free_mask[e][r] = 1;
    end
    feeding = 1;
    tb_top.h.wait_cycles(4_000);

    for (int phase = 0; phase < 3; phase++) run_phase(phase);

    feeding = 0;
    tb_top.h.wait_quiescent(200_000, 2 * PEER_REFRESH + 512);
    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_reset_peer_off");
  end
endmodule
