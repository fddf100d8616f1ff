// D raised from 256 to 2,048 and lowered to 512 at boundaries, with scheduled traffic running

module tb_top_sched_dchange;
  import rsf_tb_pkg::*;


  // Slot 1 of every 8, so no cell is stamped in a boundary cycle and a destination takes at most
  // 57 cells in any 2,048 cycles. Single-cell packets, because the cells of the new D that land
  // before the tail of the old one are dropped.
  initial if (tb_top.h.selected("top_sched_dchange")) begin
    longint stop;
    int order_before;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 500_000;
    tb_top.env.delay = 256;
    tb_top.env.skew_planes(20);
    for (int e = 0; e < TB_NUM_EP; e++)
    for (int p = 0; p < TB_NUM_PLANES; p++)
    for (int s = 1; s < RSF_SLOTS; s += 8)
    tb_top.env.wanted[e].entry[p][s] = tb_top.env.entry(e ^ 1, tb_top.env.SCHED_CLASS);
    tb_top.env.setup();

    stop = tb_top.h.cycle + 5 * RSF_SF_CYCLES;
    for (int e = 0; e < TB_NUM_EP; e++) begin
      automatic int ep = e;
      fork
        tb_top.env.feed(ep, stop, 16'h1 << (ep ^ 1), RSF_MIN_PKT_BYTES, 1500, 16'h1 << (ep ^ 1),
                        60, 40, 1);
      join_none
    end

    tb_top.h.wait_cycles(RSF_SF_CYCLES / 2);
    tb_top.env.commit_delay(2_048);
    tb_top.h.wait_cycles(tb_top.env.to_boundary() + 2_000);
    tb_top.env.expect_active(RSF_REG_ACT_DELAY, 2_048, "ACT_DELAY");
    tb_top.h.wait_cycles(RSF_SF_CYCLES / 2);
    order_before = 0;
    for (int e = 0; e < TB_NUM_EP; e++) order_before += tb_top.env.predicted(e, RSF_DROP_SCHED_ORDER);
    tb_top.env.commit_delay(512);
    tb_top.h.wait_cycles(tb_top.env.to_boundary() + 2_000);
    tb_top.env.expect_active(RSF_REG_ACT_DELAY, 512, "ACT_DELAY");
    wait fork;
    tb_top.env.drain();

    begin
      automatic int order_after = 0;
      for (int e = 0; e < TB_NUM_EP; e++) order_after += tb_top.env.predicted(e, RSF_DROP_SCHED_ORDER);
      $display("cells of D 512 released before the tail of D 2,048 and dropped: %0d",
               order_after - order_before);
      if (order_before != 0) tb_top.h.sb.error("order drops predicted while D went up");
      if (order_after == order_before)
        tb_top.h.sb.error("no cell of the lower D was stamped while the old cells were held");
    end
    tb_top.env.close("top_sched_dchange", 1, 300);
  end
endmodule
