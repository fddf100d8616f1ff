// Scheduled and best-effort streams from one source into one destination

module tb_top_sched_interleave;
  import rsf_tb_pkg::*;

  localparam int SOURCE = 0;
  localparam int DEST = 1;
  localparam int MIN_CUT_INS = 20;


  // Long best-effort packets from SOURCE keep a packet open on tid SOURCE most of the time, so
  // scheduled cells of the same tid cut into it on their own tdest
  initial if (tb_top.h.selected("top_sched_interleave")) begin
    longint stop;
    int cut_ins;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 500_000;
    tb_top.env.delay = 1_024;
    tb_top.env.skew_planes(40);
    for (int p = 0; p < TB_NUM_PLANES; p++)
    for (int s = 0; s < RSF_SLOTS; s += 2) begin
      tb_top.env.wanted[SOURCE].entry[p][s] = tb_top.env.entry(DEST, tb_top.env.SCHED_CLASS);
      tb_top.env.wanted[DEST].entry[p][s] = tb_top.env.entry(SOURCE, tb_top.env.SCHED_CLASS);
    end
    tb_top.env.setup();

    stop = tb_top.h.cycle + 3 * RSF_SF_CYCLES;
    fork
      tb_top.env.feed(SOURCE, stop, 16'h1 << DEST, 1_024, RSF_MAX_PKT_BYTES, 16'h1 << DEST, 50,
                      40, 3);
      tb_top.env.feed(DEST, stop, 16'h1 << SOURCE, RSF_MIN_PKT_BYTES, 1500, 16'h1 << SOURCE, 50,
                      40, 3);
      tb_top.env.feed(2, stop, 16'h8, RSF_MIN_PKT_BYTES, 1500, 0, 0, 0, 1);
      tb_top.env.feed(3, stop, 16'h4, RSF_MIN_PKT_BYTES, 1500, 0, 0, 0, 1);
    join
    tb_top.env.drain();

    cut_ins = tb_top.h.g_ep[DEST].u_dut.u_m_axis_sva.cut_ins_q;
    $display("ep%0d: %0d beats cut into an open packet of the same tid", DEST, cut_ins);
    if (cut_ins < MIN_CUT_INS)
      tb_top.h.sb.error($sformatf("only %0d cut-ins on ep%0d, the test needs %0d", cut_ins, DEST,
                                  MIN_CUT_INS));
    tb_top.env.close("top_sched_interleave", 1, 200);
  end
endmodule
