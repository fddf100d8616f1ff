// Scheduled cells at stamp + 256 under full best-effort load on planes 48 cycles apart

module tb_top_sched_exact_256;
  import rsf_tb_pkg::*;

  localparam int TRAFFIC_CYCLES = 40_000;
  localparam int MIN_CELLS = 1_000;


  // Partners 0 and 1, 2 and 3 carry both classes, so no plane output toward an endpoint is
  // oversubscribed and a scheduled cell never queues behind credit cells in the plane model
  initial if (tb_top.h.selected("top_sched_exact_256")) begin
    longint stop;
    longint wrap;
    int across;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 400_000;
    tb_top.env.delay = 256;
    tb_top.env.load_value = 48'h0012_00FF_A000;
    tb_top.env.skew_planes(20);
    for (int e = 0; e < TB_NUM_EP; e++)
    for (int p = 0; p < TB_NUM_PLANES; p++)
    for (int s = 0; s < RSF_SLOTS; s += 2)
    tb_top.env.wanted[e].entry[p][s] = tb_top.env.entry(e ^ 1, tb_top.env.SCHED_CLASS);
    tb_top.env.setup();

    stop = tb_top.h.cycle + TRAFFIC_CYCLES;
    for (int e = 0; e < TB_NUM_EP; e++) begin
      automatic int ep = e;
      fork
        tb_top.env.feed(ep, stop, 16'h1 << (ep ^ 1), RSF_MIN_PKT_BYTES, 1500, 16'h1 << (ep ^ 1),
                        50, 40, 3);
      join_none
    end
    wait fork;

    tb_top.env.drain();

    // The load value puts a wrap of the 24-bit stamp inside the traffic
    wrap = ((tb_top.env.load_value >> RSF_TS_W) + 1) << RSF_TS_W;
    across = 0;
    foreach (tb_top.h.model.sched_list[i])
    if (tb_top.h.model.sched_list[i].shown >= 0 && tb_top.h.model.sched_list[i].stamp_time < wrap &&
        tb_top.h.model.sched_list[i].release_time >= wrap)
      across++;
    $display("cells released across the wrap of the 24-bit stamp: %0d", across);
    if (across == 0) tb_top.h.sb.error("no cell was in flight at the wrap of the stamp");
    tb_top.env.close("top_sched_exact_256", 1, MIN_CELLS);
  end
endmodule
