// A slow plane comes back at one source under full credit load, and every packet is counted

module tb_top_plane_join_slow;
  import rsf_tb_pkg::*;

  localparam int DEST = 0;
  localparam int SOURCE = 1;
  localparam int SLOW = 3;
  localparam int SLOW_MIN = 190;
  localparam int SLOW_MAX = 200;
  localparam int FAST_MIN = 20;
  localparam int FAST_MAX = 30;
  localparam int MIN_LEN = 1024;
  localparam int MAX_LEN = 2048;
  localparam int QUEUE_DEPTH = 8;
  localparam int WARM_CYCLES = 4_000;
  localparam int DOWN_CYCLES = 2_500;
  localparam int DOWN_JITTER = 255;
  localparam int SETTLE_CYCLES = 500;
  localparam int NUM_RETURNS = 24;
  localparam int POLL = 16;
  localparam bit [3:0] ALL_PLANES = 4'hF;
  localparam bit [3:0] ALL_CLASSES = 4'hF;

  // The source queue is topped up in a process of its own
  bit load_on;

  initial begin
    wait (load_on);
    while (load_on) begin
      while (tb_top.h.drv[SOURCE].queue.size() < QUEUE_DEPTH)
        tb_top.h.queue_random(SOURCE, 1, MIN_LEN, MAX_LEN, 16'h1 << DEST, ALL_CLASSES);
      tb_top.h.wait_cycles(POLL);
    end
  end

  // Cycle in which the slow plane's up bit at ep first reads as wanted
  task automatic wait_slow_up(int ep, bit up, longint limit, output longint seen);
    bit [31:0] status;
    longint start = tb_top.h.cycle;
    seen = -1;
    do begin
      tb_top.h.wait_cycles(POLL);
      tb_top.h.read_reg(ep, RSF_REG_STATUS, status);
    end while (status[RSF_STATUS_PLANE_UP_LO+SLOW] != up && tb_top.h.cycle - start < limit);
    if (status[RSF_STATUS_PLANE_UP_LO+SLOW] == up) seen = tb_top.h.cycle;
  endtask

  task automatic check_dest_keeps_slow(int round);
    bit [31:0] status;
    tb_top.h.read_reg(DEST, RSF_REG_STATUS, status);
    if (!status[RSF_STATUS_PLANE_ACT_LO+SLOW])
      tb_top.h.sb.error($sformatf("return %0d: plane %0d not active at ep%0d (STATUS %08x)",
                                  round, SLOW, DEST, status));
  endtask

  // Loss counters of the destination, all of them from the source's flows
  task automatic read_losses(output int window, output int group);
    int counts[RSF_NUM_DROPS];
    tb_top.h.read_drops(DEST, counts);
    window = counts[RSF_DROP_ROB_WINDOW];
    group = counts[RSF_DROP_RSM_GAP] + counts[RSF_DROP_RSM_NO_SOP] + counts[RSF_DROP_RSM_LENGTH];
  endtask

  // What the source sent after the link came back: its first control cell to the destination
  // that names the slow plane in tx_mask, on any plane and on the slow plane itself, the credit
  // cells the slow plane carried ahead of the latter, and the first of them
  typedef struct {
    int first_plane;
    longint first_start;
    longint slow_start;
    int cells_ahead;
    longint first_cell;
  } join_seen_t;

  function automatic bit announces(rsf_cell item);
    rsf_hdr_t h = rsf_decode_hdr(item.hdr);
    return h.dst == DEST && h.kind == RSF_KIND_CTRL && !item.payload[RSF_CTL_CLOSE] &&
        !item.payload[RSF_CTL_RESTART] && item.payload[RSF_CTL_TXMASK_LO+SLOW];
  endfunction

  function automatic join_seen_t peek_slow();
    join_seen_t seen;
    seen.first_plane = -1;
    seen.first_start = -1;
    seen.slow_start = -1;
    seen.cells_ahead = 0;
    seen.first_cell = -1;
    foreach (tb_top.h.plane[SLOW].in_log[SOURCE][i]) begin
      rsf_cell item = tb_top.h.plane[SLOW].in_log[SOURCE][i];
      rsf_hdr_t h = rsf_decode_hdr(item.hdr);
      if (h.dst == DEST && h.kind == RSF_KIND_CREDIT) begin
        if (seen.first_cell < 0) seen.first_cell = tb_top.h.plane[SLOW].in_log_start[SOURCE][i];
        if (seen.slow_start < 0) seen.cells_ahead++;
      end
      if (announces(item) && seen.slow_start < 0)
        seen.slow_start = tb_top.h.plane[SLOW].in_log_start[SOURCE][i];
    end
    return seen;
  endfunction

  function automatic void take_first_announce(ref join_seen_t seen);
    rsf_cell cells[$];
    longint starts[$];
    tb_top.h.take_sent(SOURCE, cells, starts);
    foreach (cells[i])
    if (announces(cells[i])) begin
      seen.first_plane = cells[i].in_plane;
      seen.first_start = starts[i];
      return;
    end
  endfunction

  function automatic void log_source(bit on);
    for (int p = 0; p < TB_NUM_PLANES; p++) begin
      tb_top.h.plane[p].log_in[SOURCE] = on;
      tb_top.h.plane[p].in_log[SOURCE].delete();
      tb_top.h.plane[p].in_log_start[SOURCE].delete();
    end
  endfunction

  function automatic void drop_fast_announcements(bit on);
    for (int p = 0; p < TB_NUM_PLANES; p++)
    if (p != SLOW) tb_top.h.plane[p].tx_mask_drop[SOURCE][DEST] = on ? 4'h1 << SLOW : 4'h0;
  endfunction

  int slow_turns;

  task automatic one_return(int round, bit forced);
    longint kill_time;
    longint down_time;
    longint revive_time;
    longint up_time;
    longint data_at_down;
    longint drops_before;
    int window_before;
    int group_before;
    int window_after;
    int group_after;
    int carry_bound;
    join_seen_t seen;

    read_losses(window_before, group_before);

    // The source stops hearing the slow plane and takes it down
    kill_time = tb_top.h.cycle;
    tb_top.h.plane[SLOW].kill_link(SOURCE, 1);
    wait_slow_up(SOURCE, 0, 4 * tb_top.h.cfg.ka_timeout, down_time);
    if (down_time < 0) begin
      tb_top.h.sb.error($sformatf("return %0d: plane %0d still up at ep%0d %0d cycles after its link died",
                                  round, SLOW, SOURCE, tb_top.h.cycle - kill_time));
      down_time = tb_top.h.cycle;
    end
    data_at_down = tb_top.h.plane[SLOW].data_in_cells;

    tb_top.h.wait_cycles((DOWN_CYCLES + $urandom_range(DOWN_JITTER)) / 2);
    check_dest_keeps_slow(round);
    tb_top.h.wait_cycles(DOWN_CYCLES / 2);
    check_dest_keeps_slow(round);
    if (tb_top.h.plane[SLOW].data_in_cells != data_at_down)
      tb_top.h.sb.error($sformatf("return %0d: %0d credit cells entered plane %0d while it was down at ep%0d",
                                  round, tb_top.h.plane[SLOW].data_in_cells - data_at_down, SLOW,
                                  SOURCE));

    // Link back, and the plane rejoins the source's masks. On a forced return the destination
    // learns the new tx_mask only from the slow plane, as when the rotation puts the source's next
    // control cell there, because the announcements on the fast planes are dropped until the slow
    // one has had time to arrive.
    log_source(1);
    drops_before = 0;
    for (int p = 0; p < TB_NUM_PLANES; p++) drops_before += tb_top.h.plane[p].tx_mask_drops;
    drop_fast_announcements(forced);
    revive_time = tb_top.h.cycle;
    tb_top.h.plane[SLOW].revive_link(SOURCE);
    wait_slow_up(SOURCE, 1, 8 * tb_top.h.cfg.ka_timeout, up_time);
    if (up_time < 0) begin
      tb_top.h.sb.error($sformatf("return %0d: plane %0d never came back at ep%0d", round, SLOW,
                                  SOURCE));
      up_time = tb_top.h.cycle;
    end

    // A source may wait for the destination to confirm its new tx_mask before it sends credit
    // cells on the plane, which takes up to one refresh period and two slow transits.
    carry_bound = tb_top.h.cfg.refresh + 2 * SLOW_MAX + 512;
    do begin
      tb_top.h.wait_cycles(POLL);
      seen = peek_slow();
      if (seen.slow_start >= 0 && tb_top.h.cycle > seen.slow_start + SLOW_MAX + 2 * POLL)
        drop_fast_announcements(0);
    end while (tb_top.h.cycle - up_time < carry_bound &&
               (seen.slow_start < 0 || seen.first_cell < 0 ||
                tb_top.h.cycle < seen.slow_start + 2 * SLOW_MAX ||
                tb_top.h.cycle < seen.first_cell + 2 * SLOW_MAX));
    drop_fast_announcements(0);
    take_first_announce(seen);
    log_source(0);
    for (int p = 0; p < TB_NUM_PLANES; p++) drops_before -= tb_top.h.plane[p].tx_mask_drops;
    if (!forced && seen.first_plane == SLOW) slow_turns++;

    tb_top.h.wait_cycles(SETTLE_CYCLES);
    read_losses(window_after, group_after);
    $display("return %0d%s: plane %0d down at ep%0d at %0d (link cut at %0d), link back at %0d, up at %0d; tx_mask with plane %0d first sent to ep%0d at %0d on plane %0d, on plane %0d at %0d behind %0d credit cells, %0d dropped on the others; first credit cell on plane %0d at %0d; ROB_WINDOW +%0d, RSM_GAP/NO_SOP/LENGTH +%0d",
             round, forced ? " (forced)" : "", SLOW, SOURCE, down_time, kill_time, revive_time,
             up_time, SLOW, DEST, seen.first_start, seen.first_plane, SLOW, seen.slow_start,
             seen.cells_ahead, -drops_before, SLOW, seen.first_cell, window_after - window_before,
             group_after - group_before);
    if (seen.first_plane < 0 || (forced && seen.slow_start < 0))
      tb_top.h.sb.error($sformatf("return %0d: ep%0d sent ep%0d no control cell with plane %0d in tx_mask%s within %0d cycles of the plane coming back",
                                  round, SOURCE, DEST, SLOW, forced ? " on that plane" : "",
                                  carry_bound));
    if (seen.first_cell < 0)
      tb_top.h.sb.error($sformatf("return %0d: plane %0d carried no credit cell from ep%0d within %0d cycles of coming back",
                                  round, SLOW, SOURCE, carry_bound));
  endtask

  initial if (tb_top.h.selected("top_plane_join_slow")) begin
    int returns;
    int window;
    int group;
    int flow;
    int undelivered;

    undelivered = 0;
    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 500_000;
    tb_top.h.cfg.num_ep = 2;
    for (int p = 0; p < TB_NUM_PLANES; p++) begin
      tb_top.h.plane[p].lat_min = p == SLOW ? SLOW_MIN : FAST_MIN;
      tb_top.h.plane[p].lat_max = p == SLOW ? SLOW_MAX : FAST_MAX;
    end
    tb_top.h.bring_up();
    load_on = 1;
    tb_top.h.wait_cycles(WARM_CYCLES);

    // Every second return leaves the announcement to the slow plane
    for (returns = 0; returns < NUM_RETURNS; returns++) one_return(returns, returns % 2 == 1);
    $display("%0d returns, %0d of the %0d left to the rotation announced plane %0d on itself",
             returns, slow_turns, NUM_RETURNS / 2, SLOW);

    load_on = 0;
    tb_top.h.wait_quiescent(200_000, 2 * tb_top.h.cfg.refresh + 512);

    // Nothing may be lost, because no link or plane died while it held a cell of the source
    read_losses(window, group);
    $display("ep%0d: ROB_WINDOW %0d, RSM_GAP/NO_SOP/LENGTH %0d (model %0d and %0d), %0d of %0d packets from ep%0d delivered",
             DEST, window, group, tb_top.h.model.exp_drop[DEST][RSF_DROP_ROB_WINDOW],
             tb_top.h.model.gap_group(DEST), tb_top.h.sb.delivered_packets[DEST],
             tb_top.h.model.packets_in[SOURCE], SOURCE);
    if (tb_top.h.model.exp_drop[DEST][RSF_DROP_ROB_WINDOW] != 0 || tb_top.h.model.gap_group(DEST) != 0)
      tb_top.h.sb.error("the model saw a cell lost in a plane, which this case never loses");
    if (window != 0)
      tb_top.h.sb.error($sformatf("ep%0d: %0d cells of ep%0d dropped as ROB_WINDOW", DEST, window,
                                  SOURCE));
    if (group != 0)
      tb_top.h.sb.error($sformatf("ep%0d: %0d packets of ep%0d dropped by reassembly", DEST, group,
                                  SOURCE));
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      flow = rsf_flow(SOURCE, DEST, c);
      undelivered += tb_top.h.model.pending[flow].size();
    end
    if (undelivered != 0 || tb_top.h.sb.delivered_packets[DEST] != tb_top.h.model.packets_in[SOURCE])
      tb_top.h.sb.error($sformatf("ep%0d delivered %0d of the %0d packets ep%0d sent, %0d still pending",
                                  DEST, tb_top.h.sb.delivered_packets[DEST],
                                  tb_top.h.model.packets_in[SOURCE], SOURCE, undelivered));

    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_plane_join_slow");
  end
endmodule
