// Endpoint 0 restarts while its EP_COUNT leaves out endpoints 2 and 3, then serves them again

module tb_top_reset_ep_count;
  import rsf_tb_pkg::*;

  localparam int SOURCE = 0;
  localparam int SMALL_COUNT = 2;
  localparam int MIN_LEN = 64;
  localparam int MAX_LEN = 1024;
  localparam int PORT_DEPTH = 3;
  localparam int FEED_GAP = 64;
  localparam int RESET_CYCLES = 40;
  localparam int TICK_OFFSET = 63;
  localparam int LOSS_TICKS = 6;
  localparam int AWAKE_WAIT = 1_500;
  localparam int SHORT_OFF = 300;
  localparam int DISABLE_CYCLES = 200;
  localparam int RESUME_LIMIT = 40_000;
  localparam bit [31:0] ALL_PEERS = (1 << TB_NUM_EP) - 1;
  localparam int REFRESH_AT[TB_NUM_EP] = '{813, 1_000, 1_100, 926};

  // The pulse pin rises at the boundary commit_all reports, and the active count follows a few
  // cycles later
  localparam int COUNT_LAG = 10;

  // A peer judges a control cell less than this many cycles after its plane model hands it over,
  // which covers the last beats and the spread between planes
  localparam int JUDGE_LAG = RSF_CELL_BEATS + 72;

  // The receiver hold-off after an announcement ends 8/16 to 9/16 of its QUIET later
  localparam int HOLD_OFF = 9 * RSF_DEF_QUIET / 16;

  bit feeding;
  bit loose;
  bit served[TB_NUM_EP];
  rsf_packet given[$];

  // Control cells from the source as each peer's plane inputs take them
  longint ctrl_at[TB_NUM_EP][$];
  longint ctrl_seen[TB_NUM_EP];

  always @(posedge tb_top.h.clk)
    for (int e = 0; e < TB_NUM_EP; e++) begin
      automatic longint total = 0;
      for (int p = 0; p < TB_NUM_PLANES; p++) total += tb_top.h.plane[p].ctrl_out[e][SOURCE];
      for (longint n = ctrl_seen[e]; n < total; n++) ctrl_at[e].push_back(tb_top.h.cycle);
      ctrl_seen[e] = total;
    end

  function automatic bit removed(int dst);
    return dst >= SMALL_COUNT;
  endfunction

  // While a phase runs, packets to and from the source may go either way, except those the
  // source is given for a peer it serves again
  function automatic void mark(rsf_packet p);
    if (!loose || p.must_lose || p.deliver_time != 0) return;
    if (p.src != SOURCE && p.dst != SOURCE) return;
    if (p.src == SOURCE && served[p.dst]) return;
    p.may_lose = 1;
    p.loss_reason = "to or from the restarting source during a phase";
  endfunction

  function automatic void mark_all();
    foreach (given[i]) mark(given[i]);
  endfunction

  function automatic void give(int src, int dst, int cls, int len);
    rsf_packet p = tb_top.h.drv[src].send(dst, cls, len);
    mark(p);
    given.push_back(p);
  endfunction

  task automatic feed();
    while (feeding) begin
      for (int e = 0; e < TB_NUM_EP; e++)
      while (tb_top.h.drv[e].queue.size() < PORT_DEPTH) begin
        int dst;
        do dst = $urandom_range(TB_NUM_EP - 1); while (dst == e);
        give(e, dst, $urandom_range(RSF_NUM_CLASSES - 1), $urandom_range(MAX_LEN, MIN_LEN));
      end
      tb_top.h.wait_cycles(FEED_GAP);
    end
  endtask

  initial begin
    wait (feeding);
    fork
      feed();
    join_none
  end

  task automatic set_refresh();
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.write_reg(e, RSF_REG_REFRESH, REFRESH_AT[e]);
  endtask

  // Register setup of the source after its reset, with the smaller count
  task automatic program_source();
    tb_top.h.write_reg(SOURCE, RSF_REG_EP_ID, SOURCE);
    tb_top.h.write_reg(SOURCE, RSF_REG_PEER_EN, ALL_PEERS);
    tb_top.h.write_reg(SOURCE, RSF_REG_EP_COUNT, SMALL_COUNT);
    tb_top.h.write_reg(SOURCE, RSF_REG_PLANE_MASK, tb_top.h.cfg.plane_mask);
    tb_top.h.write_reg(SOURCE, RSF_REG_REFRESH, REFRESH_AT[SOURCE]);
    tb_top.h.write_reg(SOURCE, RSF_REG_COMMIT, 1);
  endtask

  task automatic wait_count(int expected);
    bit [31:0] count;
    longint start = tb_top.h.cycle;
    do begin
      tb_top.h.wait_cycles(32);
      tb_top.h.read_reg(SOURCE, RSF_REG_ACT_EP_COUNT, count);
    end while (count != expected && tb_top.h.cycle - start < tb_top.h.pulse.period + 512);
    if (count != expected)
      tb_top.h.sb.error($sformatf("ep%0d: ACT_EP_COUNT %0d, %0d committed", SOURCE, count, expected));
  endtask

  // A receiver counts every control cell it drops (CTL_STALE), so once more cells from the source
  // have been judged at the peer than its count grew by, one of them was accepted. The source's
  // control cells to a peer are at least 32 cycles apart and the count is read every few cycles,
  // so the cell whose number is one past the drops is taken as the first accepted.
  task automatic wait_accept(string phase, int peer, longint since, int stale_base,
                             output longint accepted);
    int first = 0;
    int stale;
    accepted = -1;
    while (first < ctrl_at[peer].size() && ctrl_at[peer][first] < since) first++;
    while (accepted < 0 && tb_top.h.cycle - since < RESUME_LIMIT) begin
      int judged = 0;
      tb_top.h.read_drop(peer, RSF_DROP_CTL_STALE, stale);
      for (int i = first; i < ctrl_at[peer].size(); i++)
        if (ctrl_at[peer][i] + JUDGE_LAG <= tb_top.h.cycle) judged++;
      if (judged > stale - stale_base) accepted = ctrl_at[peer][first + stale - stale_base];
      else tb_top.h.wait_cycles(4);
    end
    if (accepted < 0) begin
      tb_top.h.sb.error($sformatf("%s: ep%0d accepted no control cell from ep%0d in %0d cycles",
                                  phase, peer, SOURCE, RESUME_LIMIT));
      return;
    end
    $display("%s: ep%0d accepted a control cell from ep%0d %0d cycles after it was served again",
             phase, peer, SOURCE, accepted - since);
    if (accepted - since > 2 * REFRESH_AT[peer])
      tb_top.h.sb.error($sformatf("%s: ep%0d took %0d cycles to accept a control cell, more than two of its REFRESH periods (%0d)",
                                  phase, peer, accepted - since, 2 * REFRESH_AT[peer]));
  endtask

  // Every packet the source is given for the peer after serving it again arrives. Packets given
  // while we wait are left to the next wait and to the final drain.
  task automatic wait_delivered(string phase, int peer, longint since);
    longint start = tb_top.h.cycle;
    longint first_out = -1;
    longint worst = 0;
    int waiting;
    int count;
    do begin
      tb_top.h.wait_cycles(64);
      waiting = 0;
      count = 0;
      foreach (given[i])
      if (given[i].src == SOURCE && given[i].dst == peer && given[i].accept_time > since &&
          given[i].accept_time <= start) begin
        count++;
        if (given[i].deliver_time == 0) waiting++;
        else begin
          if (first_out < 0 || given[i].deliver_time < first_out) first_out = given[i].deliver_time;
          if (given[i].deliver_time - given[i].accept_time > worst)
            worst = given[i].deliver_time - given[i].accept_time;
        end
      end
    end while ((waiting != 0 || count == 0) && tb_top.h.cycle - start < RESUME_LIMIT);
    $display("%s: ep%0d to ep%0d, %0d packets, the first delivered %0d cycles after it was served again, worst wait %0d cycles",
             phase, SOURCE, peer, count, first_out < 0 ? -1 : first_out - since, worst);
    if (waiting != 0 || count == 0)
      tb_top.h.sb.error($sformatf("%s: %0d of %0d packets from ep%0d to ep%0d undelivered after %0d cycles",
                                  phase, waiting, count, SOURCE, peer, RESUME_LIMIT));
  endtask

  // Normal cells that reach the peer within its hold-off after the accepted announcement are
  // dropped. The order window lets a cell near either end go either way, and the accepted
  // cell itself is never counted.
  task automatic check_stale(string phase, int peer, longint since, longint accepted,
                             int stale_base);
    int stale;
    int bound = 0;
    tb_top.h.read_drop(peer, RSF_DROP_CTL_STALE, stale);
    foreach (ctrl_at[peer][i])
      if (ctrl_at[peer][i] >= since - JUDGE_LAG && ctrl_at[peer][i] <= accepted + HOLD_OFF + JUDGE_LAG)
        bound++;
    if (bound > 0) bound--;
    $display("%s: ep%0d CTL_STALE grew by %0d, at most %0d", phase, peer, stale - stale_base, bound);
    if (stale - stale_base > bound)
      tb_top.h.sb.error($sformatf("%s: ep%0d CTL_STALE grew by %0d, the hold-off allows %0d",
                                  phase, peer, stale - stale_base, bound));
  endtask

  // mode 0 reset after the peers counted the source lost, 1 reset before, 2 disable and enable
  task automatic run_phase(string phase, int mode);
    longint boundary;
    longint release_cycle;
    longint since;
    longint accepted[TB_NUM_EP];
    int stale_base[TB_NUM_EP];
    bit [31:0] status;
    int loss_wait = 0;

    for (int e = SMALL_COUNT; e < TB_NUM_EP; e++) begin
      int wait_for = LOSS_TICKS * (REFRESH_AT[e] - TICK_OFFSET) + 2_000;
      if (wait_for > loss_wait) loss_wait = wait_for;
      served[e] = 0;
    end
    loose = 1;
    mark_all();

    // Lower the count
    fork
      tb_top.h.commit_all(16'h1 << SOURCE, RSF_REG_EP_COUNT, SMALL_COUNT, RSF_REG_ACT_EP_COUNT,
                          boundary);
    join
    $display("%s: ep%0d serves only ep0 to ep%0d from cycle %0d", phase, SOURCE, SMALL_COUNT - 1,
             boundary + COUNT_LAG);
    tb_top.h.wait_cycles(mode == 1 ? SHORT_OFF : loss_wait);
    for (int e = SMALL_COUNT; e < TB_NUM_EP; e++)
      tb_top.h.read_drop(e, RSF_DROP_CTL_STALE, stale_base[e]);

    // Restart the source
    if (mode == 2) begin
      tb_top.h.write_reg(SOURCE, RSF_REG_CTRL, 1 << RSF_CTRL_FAIL_SILENT);
      tb_top.h.wait_cycles(DISABLE_CYCLES);
      tb_top.h.enable(SOURCE);
    end else begin
      tb_top.h.reset_endpoint(SOURCE, RESET_CYCLES, release_cycle);
      while (tb_top.h.cycle <= release_cycle) tb_top.h.wait_cycles(1);
      program_source();
      tb_top.h.enable(SOURCE);
    end
    mark_all();
    tb_top.h.wait_planes(SOURCE, tb_top.h.cfg.plane_mask, 20_000);
    wait_count(SMALL_COUNT);
    $display("%s: ep%0d quiet period over by cycle %0d", phase, SOURCE, tb_top.h.cycle);
    tb_top.h.wait_cycles(AWAKE_WAIT);

    // Raise the count
    fork
      tb_top.h.commit_all(16'h1 << SOURCE, RSF_REG_EP_COUNT, TB_NUM_EP, RSF_REG_ACT_EP_COUNT,
                          boundary);
    join
    since = boundary + COUNT_LAG;
    for (int e = SMALL_COUNT; e < TB_NUM_EP; e++) begin
      served[e] = 1;
      for (int c = 0; c < RSF_NUM_CLASSES; c++) give(SOURCE, e, c, $urandom_range(MAX_LEN, MIN_LEN));
    end
    tb_top.h.read_reg(SOURCE, RSF_REG_STATUS, status);
    if (status[RSF_STATUS_QUIET]) tb_top.h.sb.error($sformatf("%s: STATUS.QUIET set again", phase));

    for (int e = SMALL_COUNT; e < TB_NUM_EP; e++) begin
      automatic int peer = e;
      fork
        wait_accept(phase, peer, since, stale_base[peer], accepted[peer]);
      join_none
    end
    wait fork;
    for (int e = SMALL_COUNT; e < TB_NUM_EP; e++) wait_delivered(phase, e, since);
    for (int e = SMALL_COUNT; e < TB_NUM_EP; e++)
      if (accepted[e] >= 0) check_stale(phase, e, since, accepted[e], stale_base[e]);

    // Later packets to and from the source must all arrive
    loose = 0;
    tb_top.h.wait_cycles(4 * RSF_DEF_QUIET);
  endtask

  initial if (tb_top.h.selected("top_reset_ep_count")) begin
    tb_top.h.wait_cycles(8);
    tb_top.h.cfg.watchdog_cycles = 1_000_000;
    tb_top.h.bring_up();
    set_refresh();
    for (int e = 0; e < TB_NUM_EP; e++) begin
      tb_top.h.model.free_mask[e][RSF_DROP_ING_FLUSH] = 1;
      tb_top.h.model.free_mask[e][RSF_DROP_ING_DEST] = 1;
      tb_top.h.model.free_mask[e][RSF_DROP_RX_SRC_DISABLED] = 1;
      tb_top.h.model.free_mask[e][RSF_DROP_ROB_RESYNC] = 1;
      tb_top.h.model.free_mask[e][RSF_DROP_RSM_RESYNC] = 1;
      tb_top.h.model.free_mask[e][RSF_DROP_CTL_STALE] = e >= SMALL_COUNT;
    end
    feeding = 1;
    tb_top.h.wait_cycles(4_000);

    run_phase("phase A", 0);
    run_phase("phase B", 1);
    run_phase("phase C", 2);

    feeding = 0;
    tb_top.h.wait_quiescent(200_000, 2 * REFRESH_AT[2] + 512);
    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_reset_ep_count");
  end
endmodule
