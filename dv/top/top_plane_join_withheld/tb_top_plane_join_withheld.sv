// A slow plane comes back at one source while its peer hears nothing of the new tx_mask for 1,500 cycles

module tb_top_plane_join_withheld;
  import rsf_tb_pkg::*;

  localparam int DEST = 0;
  localparam int WARM_CYCLES = 4_000;
  localparam int DOWN_CYCLES = 2_500;
  localparam int DOWN_JITTER = 255;
  localparam int WITHHOLD_CYCLES = 1_500;
  localparam int SETTLE_CYCLES = 500;
  localparam int NUM_RETURNS = 30;
  localparam bit [3:0] ALL_PLANES = 4'hF;
  localparam int LOAD_DEST = DEST;
  localparam bit [3:0] LOAD_CLASSES = 4'hF;

  `include "top_slow_plane.svh"

  rsf_join_watch watch;

  function automatic longint withheld_cells();
    longint total = 0;
    for (int p = 0; p < TB_NUM_PLANES; p++) total += tb_top.h.plane[p].tx_mask_drops;
    return total;
  endfunction

  function automatic void withhold(bit on);
    tb_top.h.drop_tx_mask(SOURCE, DEST, SLOW, ALL_PLANES, on);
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

    tb_top.h.read_losses(DEST, window_before, group_before);

    // link toward the source dies
    tb_top.h.cut_plane_link(SOURCE, SLOW, round, POLL, kill_time, down_time);
    data_at_down = tb_top.h.plane[SLOW].data_in_cells;
    tb_top.h.wait_cycles(DOWN_CYCLES + $urandom_range(DOWN_JITTER));
    tb_top.h.check_down_plane_idle(SOURCE, SLOW, round, data_at_down);

    // Link back with every control cell that names the plane in tx_mask withheld
    log_slow(1);
    joins_before = watch.joins;
    withheld_before = withheld_cells();
    withhold(1);
    tb_top.h.restore_plane_link(SOURCE, SLOW, round, POLL, revive_time, up_time);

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
    tb_top.h.read_losses(DEST, window_after, group_after);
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
    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 500_000;
    tb_top.h.cfg.num_ep = 2;
    tb_top.h.set_plane_latency(SLOW, SLOW_MIN, SLOW_MAX, FAST_MIN, FAST_MAX);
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
    tb_top.h.check_no_loss(SOURCE, DEST);

    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_plane_join_withheld");
  end
endmodule
