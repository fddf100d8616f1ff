// Calendar swap while scheduled cells are in flight

module tb_top_sched_swap;
  import rsf_tb_pkg::*;

  localparam int DELAY = 4_096;


  // Calendar A serves the partner on planes 0 and 1. Calendar B moves the partner to planes 2
  // and 3 and adds the endpoint across, so the scheduled stream to the partner runs through the
  // boundary on other slots.
  function automatic void calendar_a();
    tb_top.env.clear_wanted();
    for (int e = 0; e < TB_NUM_EP; e++)
    for (int p = 0; p < 2; p++)
    for (int s = 0; s < RSF_SLOTS; s += 4)
    tb_top.env.wanted[e].entry[p][s] = tb_top.env.entry(e ^ 1, tb_top.env.SCHED_CLASS);
  endfunction

  function automatic void calendar_b();
    tb_top.env.clear_wanted();
    for (int e = 0; e < TB_NUM_EP; e++)
    for (int s = 0; s < RSF_SLOTS; s += 4) begin
      tb_top.env.wanted[e].entry[2][s+2] = tb_top.env.entry(e ^ 1, tb_top.env.SCHED_CLASS);
      tb_top.env.wanted[e].entry[3][s+2] = tb_top.env.entry(e ^ 1, tb_top.env.SCHED_CLASS);
      tb_top.env.wanted[e].entry[0][s] = tb_top.env.entry(e ^ 2, tb_top.env.SCHED_CLASS);
    end
  endfunction

  initial if (tb_top.h.selected("top_sched_swap")) begin
    longint stop;
    longint boundary;
    int across;
    int under_old;
    int under_new;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 500_000;
    tb_top.env.delay = DELAY;
    tb_top.env.skew_planes(40);
    calendar_a();
    tb_top.env.setup();

    // Partner traffic under A, then B written to the shadow bank and armed mid-superframe
    stop = tb_top.h.cycle + 3 * RSF_SF_CYCLES;
    for (int e = 0; e < TB_NUM_EP; e++) begin
      automatic int ep = e;
      fork
        tb_top.env.feed(ep, stop, 16'h1 << (ep ^ 1), RSF_MIN_PKT_BYTES, 1500, 16'h1 << (ep ^ 1),
                        50, 60, 3);
      join_none
    end
    calendar_b();
    tb_top.h.wait_cycles(RSF_SF_CYCLES);
    tb_top.env.write_calendars();
    tb_top.env.wait_mid_superframe();
    tb_top.env.swap_calendars();

    // Under B the endpoint across takes scheduled traffic too
    wait fork;
    stop = tb_top.h.cycle + 2 * RSF_SF_CYCLES;
    for (int e = 0; e < TB_NUM_EP; e++) begin
      automatic int ep = e;
      fork
        tb_top.env.feed(ep, stop, 16'h1 << (ep ^ 1), RSF_MIN_PKT_BYTES, 1500,
                        (16'h1 << (ep ^ 1)) | (16'h1 << (ep ^ 2)), 50, 60, 3);
      join_none
    end
    wait fork;
    tb_top.env.drain();

    // Cells stamped under A and released under B, and cells on both calendars
    across = 0;
    under_old = 0;
    under_new = 0;
    boundary = tb_top.env.load_value + tb_top.h.model.cal_from_sf[0][$] * RSF_SF_CYCLES;
    foreach (tb_top.h.model.sched_list[i]) begin
      automatic rsf_sched_cell c = tb_top.h.model.sched_list[i];
      if (c.shown < 0) continue;
      if (c.stamp_time < boundary && c.release_time >= boundary) across++;
      if (c.stamp_time < boundary) under_old++;
      else under_new++;
    end
    $display("swap at timebase %0d: %0d cells across it, %0d stamped before and %0d after", boundary,
             across, under_old, under_new);
    if (across == 0 || under_old == 0 || under_new == 0)
      tb_top.h.sb.error("the swap did not happen with cells in flight on both calendars");
    tb_top.env.close("top_sched_swap", 1, 200);
  end
endmodule
