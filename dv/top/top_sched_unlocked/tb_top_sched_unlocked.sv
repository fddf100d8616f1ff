// Scheduled traffic while an endpoint is not locked: dropped at ingress or at the destination

module tb_top_sched_unlocked;
  import rsf_tb_pkg::*;

  localparam int UNLOCKED = 3;
  localparam int MIN_DROPS = 100;


  // UNLOCKED sends scheduled packets far faster than any calendar drains, so a design that queued
  // them would reach the VOQ cap and hold the port. Endpoint 0 sends scheduled cells to it.
  initial if (tb_top.h.selected("top_sched_unlocked")) begin
    longint stop;
    int be_from_unlocked;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 500_000;
    tb_top.env.delay = 1_024;
    tb_top.env.lock_mask = 4'h7;
    tb_top.env.skew_planes(40);
    for (int p = 0; p < TB_NUM_PLANES; p++)
    for (int s = 0; s < RSF_SLOTS; s += 4) begin
      tb_top.env.wanted[0].entry[p][s] = tb_top.env.entry(UNLOCKED, tb_top.env.SCHED_CLASS);
      tb_top.env.wanted[UNLOCKED].entry[p][s] = tb_top.env.entry(0, tb_top.env.SCHED_CLASS);
    end
    tb_top.env.setup();

    stop = tb_top.h.cycle + 2 * RSF_SF_CYCLES;
    fork
      tb_top.env.feed(0, stop, 16'hE, RSF_MIN_PKT_BYTES, 1500, 16'h1 << UNLOCKED, 40, 60, 3);
      tb_top.env.feed(1, stop, 16'hD, RSF_MIN_PKT_BYTES, 1500, 0, 0, 0, 1);
      tb_top.env.feed(2, stop, 16'hB, RSF_MIN_PKT_BYTES, 1500, 0, 0, 0, 1);
      tb_top.env.feed(UNLOCKED, stop, 16'h7, RSF_MIN_PKT_BYTES, 1500, 16'h7, 60, 4, 3);
    join
    tb_top.env.drain();

    be_from_unlocked = 0;
    for (int d = 0; d < TB_NUM_EP; d++)
    if (d != UNLOCKED)
      be_from_unlocked += tb_top.h.model.next_pkt_no[rsf_flow(UNLOCKED, d, tb_top.env.BE_CLASS)];
    $display("ep%0d: %0d scheduled packets dropped at ingress, %0d best-effort packets sent",
             UNLOCKED, tb_top.env.predicted(UNLOCKED, RSF_DROP_ING_SCHED_UNLOCKED),
             be_from_unlocked);
    $display("ep%0d: %0d scheduled cells dropped on arrival", UNLOCKED,
             tb_top.env.predicted(UNLOCKED, RSF_DROP_SCHED_UNLOCKED));
    if (tb_top.env.predicted(UNLOCKED, RSF_DROP_ING_SCHED_UNLOCKED) < MIN_DROPS ||
        tb_top.env.predicted(UNLOCKED, RSF_DROP_SCHED_UNLOCKED) == 0 || be_from_unlocked < 50)
      tb_top.h.sb.error("too little traffic of one kind to show the unlocked rules");
    tb_top.env.close("top_sched_unlocked", 1, 0);
  end
endmodule
