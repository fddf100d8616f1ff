// A slow plane comes back at one source under full credit load, and every packet is counted

module tb_top_plane_join_slow;
  import rsf_tb_pkg::*;

  localparam int DEST = 0;
  localparam int WARM_CYCLES = 4_000;
  localparam int DOWN_CYCLES = 2_500;
  localparam int DOWN_JITTER = 255;
  localparam int SETTLE_CYCLES = 500;
  localparam int NUM_RETURNS = 24;
  localparam int LOAD_DEST = DEST;
  localparam bit [3:0] LOAD_CLASSES = 4'hF;

  `include "top_slow_plane.svh"

  task automatic check_dest_keeps_slow(int round);
    bit [31:0] status;
    tb_top.h.read_reg(DEST, RSF_REG_STATUS, status);
    if (!status[RSF_STATUS_PLANE_ACT_LO+SLOW])
      tb_top.h.sb.error($sformatf("return %0d: plane %0d not active at ep%0d (STATUS %08x)",
                                  round, SLOW, DEST, status));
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
    tb_top.h.drop_tx_mask(SOURCE, DEST, SLOW, ~(4'h1 << SLOW), on);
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

    tb_top.h.read_losses(DEST, window_before, group_before);

    // The source stops hearing the slow plane and takes it down
    tb_top.h.cut_plane_link(SOURCE, SLOW, round, POLL, kill_time, down_time);
    data_at_down = tb_top.h.plane[SLOW].data_in_cells;

    tb_top.h.wait_cycles((DOWN_CYCLES + $urandom_range(DOWN_JITTER)) / 2);
    check_dest_keeps_slow(round);
    tb_top.h.wait_cycles(DOWN_CYCLES / 2);
    check_dest_keeps_slow(round);
    tb_top.h.check_down_plane_idle(SOURCE, SLOW, round, data_at_down);

    // Link back, and the plane rejoins the source's masks. On a forced return the destination
    // learns the new tx_mask only from the slow plane, as when the rotation puts the source's next
    // control cell there, because the announcements on the fast planes are dropped until the slow
    // one has had time to arrive.
    log_source(1);
    drops_before = 0;
    for (int p = 0; p < TB_NUM_PLANES; p++) drops_before += tb_top.h.plane[p].tx_mask_drops;
    drop_fast_announcements(forced);
    tb_top.h.restore_plane_link(SOURCE, SLOW, round, POLL, revive_time, up_time);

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
    tb_top.h.read_losses(DEST, window_after, group_after);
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

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 500_000;
    tb_top.h.cfg.num_ep = 2;
    tb_top.h.set_plane_latency(SLOW, SLOW_MIN, SLOW_MAX, FAST_MIN, FAST_MAX);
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
    tb_top.h.check_no_loss(SOURCE, DEST);

    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_plane_join_slow");
  end
endmodule
