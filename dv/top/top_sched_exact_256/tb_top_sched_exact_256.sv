// Scheduled cells at stamp + 256 under full best-effort load on planes 48 cycles apart

module tb_top_sched_exact_256;
  import rsf_tb_pkg::*;

  localparam int TRAFFIC_CYCLES = 40_000;
  localparam int MIN_CELLS = 1_000;


  // Partners 0 and 1, 2 and 3 carry both classes, so no plane output toward an endpoint is
  // oversubscribed and a scheduled cell never queues behind credit cells in the plane model
  initial if (tb_top.h.selected("top_sched_exact_256")) begin
    longint stop;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 400_000;
    tb_top.env.delay = 256;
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
    tb_top.env.close("top_sched_exact_256", 1, MIN_CELLS);
  end
endmodule
