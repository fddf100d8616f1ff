// A slow plane comes back at one source while its peer hears nothing of the new tx_mask for 1,500 cycles

module tb_top_plane_join_withheld;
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
  localparam int WITHHOLD_CYCLES = 1_500;
  localparam int SETTLE_CYCLES = 500;
  localparam int NUM_RETURNS = 30;
  localparam int POLL = 16;
  localparam bit [3:0] ALL_CLASSES = 4'hF;

  rsf_join_watch watch;

  // Source load
  bit load_on;

  initial begin
    wait (load_on);
    while (load_on) begin
      while (tb_top.h.drv[SOURCE].queue.size() < QUEUE_DEPTH)
        tb_top.h.queue_random(SOURCE, 1, MIN_LEN, MAX_LEN, 16'h1 << DEST, ALL_CLASSES);
      tb_top.h.wait_cycles(POLL);
    end
  end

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

  task automatic read_losses(output int window, output int group);
    int counts[RSF_NUM_DROPS];
    tb_top.h.read_drops(DEST, counts);
    window = counts[RSF_DROP_ROB_WINDOW];
    group = counts[RSF_DROP_RSM_GAP] + counts[RSF_DROP_RSM_NO_SOP] + counts[RSF_DROP_RSM_LENGTH];
  endtask

  function automatic longint withheld_cells();
    longint total = 0;
    for (int p = 0; p < TB_NUM_PLANES; p++) total += tb_top.h.plane[p].tx_mask_drops;
    return total;
  endfunction

  function automatic void withhold(bit on);
    for (int p = 0; p < TB_NUM_PLANES; p++)
      tb_top.h.plane[p].tx_mask_drop[SOURCE][DEST] = on ? 4'h1 << SLOW : 4'h0;
  endfunction

  // First credit cell of the source to the destination on the slow plane since logging began
  function automatic longint first_slow_cell();
    foreach (tb_top.h.plane[SLOW].in_log[SOURCE][i]) begin
      rsf_hdr_t h = rsf_decode_hdr(tb_top.h.plane[SLOW].in_log[SOURCE][i].hdr);
      if (h.dst == DEST && h.kind == RSF_KIND_CREDIT) return tb_top.h.plane[SLOW].in_log_start[SOURCE][i];
    end
    return -1;
  endfunction

  function automatic void log_slow(bit on);
    tb_top.h.plane[SLOW].log_in[SOURCE] = on;
    tb_top.h.plane[SLOW].in_log[SOURCE].delete();
    tb_top.h.plane[SLOW].in_log_start[SOURCE].delete();
  endfunction

  longint total_withheld;

  task automatic one_return(int round);
    longint kill_time;
    longint down_time;
    longint revive_time;
    longint up_time;
    longint hold_start;
    longint release_time;
    longint first_cell;
    longint withheld_before;
    longint data_at_down;
    int window_before;
    int group_before;
    int window_after;
    int group_after;
    int joins_before;
    int carry_bound;

    read_losses(window_before, group_before);

    // link toward the source dies
    kill_time = tb_top.h.cycle;
    tb_top.h.plane[SLOW].kill_link(SOURCE, 1);
    wait_slow_up(SOURCE, 0, 4 * tb_top.h.cfg.ka_timeout, down_time);
    if (down_time < 0) begin
      tb_top.h.sb.error($sformatf("return %0d: plane %0d still up at ep%0d %0d cycles after its link died",
                                  round, SLOW, SOURCE, tb_top.h.cycle - kill_time));
      down_time = tb_top.h.cycle;
    end
    data_at_down = tb_top.h.plane[SLOW].data_in_cells;
    tb_top.h.wait_cycles(DOWN_CYCLES + $urandom_range(DOWN_JITTER));
    if (tb_top.h.plane[SLOW].data_in_cells != data_at_down)
      tb_top.h.sb.error($sformatf("return %0d: %0d credit cells entered plane %0d while it was down at ep%0d",
                                  round, tb_top.h.plane[SLOW].data_in_cells - data_at_down, SLOW,
                                  SOURCE));

    // Link back with every control cell that names the plane in tx_mask withheld
    log_slow(1);
    joins_before = watch.joins;
    withheld_before = withheld_cells();
    withhold(1);
    revive_time = tb_top.h.cycle;
    tb_top.h.plane[SLOW].revive_link(SOURCE);
    wait_slow_up(SOURCE, 1, 8 * tb_top.h.cfg.ka_timeout, up_time);
    if (up_time < 0) begin
      tb_top.h.sb.error($sformatf("return %0d: plane %0d never came back at ep%0d", round, SLOW,
                                  SOURCE));
      up_time = tb_top.h.cycle;
    end

    // The hold runs from the first withheld cell
    while (withheld_cells() == withheld_before && tb_top.h.cycle - up_time < tb_top.h.cfg.refresh)
      tb_top.h.wait_cycles(1);
    hold_start = tb_top.h.cycle;
    if (withheld_cells() == withheld_before)
      tb_top.h.sb.error($sformatf("return %0d: ep%0d sent no control cell with plane %0d in tx_mask within one refresh period of the plane coming up",
                                  round, SOURCE, SLOW));
    tb_top.h.wait_cycles(WITHHOLD_CYCLES);
    withhold(0);
    release_time = tb_top.h.cycle;
    first_cell = first_slow_cell();
    if (first_cell >= 0)
      tb_top.h.sb.error($sformatf("return %0d: ep%0d started a credit cell on plane %0d at %0d, while ep%0d had not seen the new tx_mask",
                                  round, SOURCE, SLOW, first_cell, DEST));

    // After the release the join takes one control cell round trip
    carry_bound = tb_top.h.cfg.refresh + 2 * SLOW_MAX + 512;
    while (first_slow_cell() < 0 && tb_top.h.cycle - release_time < carry_bound)
      tb_top.h.wait_cycles(POLL);
    first_cell = first_slow_cell();
    log_slow(0);
    total_withheld += withheld_cells() - withheld_before;

    tb_top.h.wait_cycles(SETTLE_CYCLES);
    read_losses(window_after, group_after);
    $display("return %0d: plane %0d down at ep%0d at %0d (link cut at %0d), link back at %0d, up at %0d; %0d control cells withheld from %0d to %0d; echo of epoch %0d at ep%0d at %0d; first credit cell on plane %0d at %0d; ROB_WINDOW +%0d, RSM_GAP/NO_SOP/LENGTH +%0d",
             round, SLOW, SOURCE, down_time, kill_time, revive_time, up_time,
             withheld_cells() - withheld_before, hold_start, release_time, watch.join_epoch, SOURCE,
             watch.echo_at, SLOW, first_cell, window_after - window_before,
             group_after - group_before);
    if (watch.joins != joins_before + 1)
      tb_top.h.sb.error($sformatf("return %0d: plane %0d joined the tx_mask of ep%0d %0d times",
                                  round, SLOW, SOURCE, watch.joins - joins_before));
    if (first_cell < 0)
      tb_top.h.sb.error($sformatf("return %0d: plane %0d carried no credit cell from ep%0d within %0d cycles of the release",
                                  round, SLOW, SOURCE, carry_bound));
  endtask

  initial if (tb_top.h.selected("top_plane_join_withheld")) begin
    int window;
    int group;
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
    watch = new(SOURCE, DEST, SLOW, tb_top.h.sb);
    for (int p = 0; p < TB_NUM_PLANES; p++) tb_top.h.plane[p].watch = watch;
    load_on = 1;
    tb_top.h.wait_cycles(WARM_CYCLES);

    for (int round = 0; round < NUM_RETURNS; round++) one_return(round);
    $display("%0d returns, %0d control cells withheld, %0d joins echoed, %0d credit cells sent early on %0d joins",
             NUM_RETURNS, total_withheld, watch.echoed_joins, watch.early_cells, watch.early_joins);

    load_on = 0;
    tb_top.h.wait_quiescent(200_000, 2 * tb_top.h.cfg.refresh + 512);

    // No link or plane died holding a cell of the source, so nothing may be lost
    read_losses(window, group);
    $display("ep%0d: ROB_WINDOW %0d, RSM_GAP/NO_SOP/LENGTH %0d (model %0d and %0d), %0d of %0d packets from ep%0d delivered",
             DEST, window, group, tb_top.h.model.exp_drop[DEST][RSF_DROP_ROB_WINDOW],
             tb_top.h.model.gap_group(DEST), tb_top.h.sb.delivered_packets[DEST],
             tb_top.h.model.packets_in[SOURCE], SOURCE);
    if (tb_top.h.model.exp_drop[DEST][RSF_DROP_ROB_WINDOW] != 0 || tb_top.h.model.gap_group(DEST) != 0)
      tb_top.h.sb.error("the model saw a cell lost in a plane, which this case never loses");
    if (window != 0 || group != 0)
      tb_top.h.sb.error($sformatf("ep%0d: %0d cells of ep%0d dropped as ROB_WINDOW and %0d packets by reassembly",
                                  DEST, window, SOURCE, group));
    for (int c = 0; c < RSF_NUM_CLASSES; c++)
      undelivered += tb_top.h.model.pending[rsf_flow(SOURCE, DEST, c)].size();
    if (undelivered != 0 || tb_top.h.sb.delivered_packets[DEST] != tb_top.h.model.packets_in[SOURCE])
      tb_top.h.sb.error($sformatf("ep%0d delivered %0d of the %0d packets ep%0d sent, %0d still pending",
                                  DEST, tb_top.h.sb.delivered_packets[DEST],
                                  tb_top.h.model.packets_in[SOURCE], SOURCE, undelivered));

    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_plane_join_withheld");
  end
endmodule
