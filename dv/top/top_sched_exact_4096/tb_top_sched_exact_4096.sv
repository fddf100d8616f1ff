// Scheduled cells at stamp + 4,096 under full uniform best-effort load on planes 48 cycles apart

module tb_top_sched_exact_4096;
  import rsf_tb_pkg::*;

  localparam int TRAFFIC_CYCLES = 60_000;
  localparam int MIN_CELLS = 1_000;
  localparam int PARTITION = 384;


  // Every third slot of every plane, each source to another destination per slot, so no two
  // sources meet in one slot of one plane. A destination then takes at most 4 cells per 54
  // cycles, at most 304 in any 4,096 cycles, inside the 384-cell partition.
  initial if (tb_top.h.selected("top_sched_exact_4096")) begin
    longint stop;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 600_000;
    tb_top.env.delay = RSF_D_MAX;
    tb_top.env.part = PARTITION;
    tb_top.env.skew_planes(180);
    for (int e = 0; e < TB_NUM_EP; e++)
    for (int p = 0; p < TB_NUM_PLANES; p++)
    for (int s = 0; s < RSF_SLOTS; s += 3)
    tb_top.env.wanted[e].entry[p][s] = tb_top.env.entry((e + 1 + (s / 3 + p) % 3) % TB_NUM_EP,
                                                        tb_top.env.SCHED_CLASS);
    tb_top.env.setup();

    stop = tb_top.h.cycle + TRAFFIC_CYCLES;
    for (int e = 0; e < TB_NUM_EP; e++) begin
      automatic int ep = e;
      fork
        tb_top.env.feed(ep, stop, 16'hF & ~(16'h1 << ep), RSF_MIN_PKT_BYTES, 1500,
                        16'hF & ~(16'h1 << ep), 50, 60, 3);
      join_none
    end
    wait fork;

    tb_top.env.drain();
    tb_top.env.close("top_sched_exact_4096", 1, MIN_CELLS);
  end
endmodule
