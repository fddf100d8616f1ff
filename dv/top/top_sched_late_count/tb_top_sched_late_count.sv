// Early pulses step the timebase over scheduled cells; every cell sent is released or counted once

module tb_top_sched_late_count;
  import rsf_tb_pkg::*;

  localparam int SRC = 0;
  localparam int DST = 1;
  localparam int NUM_STEPS = 8;
  localparam int EARLY_MIN = 21;
  localparam int EARLY_MAX = 1_500;
  // The calendar below carries one cell per 24 cycles, because a VOQ skips the slots that start
  // within 8 cycles of its last cell, so the source offers less than that
  localparam int SCHED_GAP = 32;
  localparam int MIN_CHECKED = 200;

  bit watching;
  longint released;
  longint aborted;

  // Scheduled packets of the watched flow taken at the destination
  always @(posedge tb_top.h.clk) begin
    if (watching && tb_top.h.m_axis_tvalid[DST] === 1'b1 && tb_top.h.m_axis_tready[DST] === 1'b1 &&
        tb_top.h.m_axis_tlast[DST] && tb_top.h.m_axis_tid[DST] == SRC &&
        tb_top.h.m_axis_tdest[DST] == tb_top.env.SCHED_CLASS) begin
      if (tb_top.h.m_axis_tuser[DST][2]) aborted++;
      else released++;
    end
  end

  initial if (tb_top.h.selected("top_sched_late_count")) begin
    longint stop;
    longint sent;
    int dropped;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 600_000;
    tb_top.env.delay = 1_024;
    tb_top.env.skew_planes(40);
    for (int p = 0; p < TB_NUM_PLANES; p++)
    for (int s = 0; s < RSF_SLOTS; s++)
    if (s % 8 < 4) tb_top.env.wanted[SRC].entry[p][s] = tb_top.env.entry(DST, tb_top.env.SCHED_CLASS);
    tb_top.env.setup();

    watching = 1;
    stop = tb_top.h.cycle + (NUM_STEPS + 1) * RSF_SF_CYCLES;
    fork
      tb_top.env.feed(SRC, stop, 16'h0, RSF_MIN_PKT_BYTES, RSF_MIN_PKT_BYTES, 16'h1 << DST, 100,
                      SCHED_GAP, 1);
    join_none

    // Each pulse comes early, so the timebase steps forward over cells in flight
    for (int n = 0; n < NUM_STEPS; n++) begin
      automatic int early = $urandom_range(EARLY_MAX, EARLY_MIN);
      automatic longint pulses;
      tb_top.env.wait_mid_superframe();
      tb_top.h.pulse.next_pulse -= early;
      pulses = tb_top.h.pulse.count;
      while (tb_top.h.pulse.count == pulses) tb_top.h.wait_cycles(1);
      $display("pulse %0d cycles early at cycle %0d", early, tb_top.h.cycle);
    end
    wait fork;
    tb_top.env.drain();
    watching = 0;

    // Cells into the planes against releases and scheduled drops at the destination
    sent = 0;
    for (int p = 0; p < TB_NUM_PLANES; p++) sent += tb_top.h.sb.sched_cells[p];
    tb_top.h.read_sched_drops(DST, dropped);
    $display("%0d scheduled cells sent, %0d released, %0d aborted, %0d counted as drops at ep%0d", sent,
             released, aborted, dropped, DST);
    if (released + dropped != sent)
      tb_top.h.sb.error($sformatf(
                        "%0d scheduled cells sent to ep%0d, %0d released and %0d counted in its drop counters",
                        sent, DST, released, dropped));
    if (aborted != 0)
      tb_top.h.sb.error($sformatf("ep%0d: %0d null beats on single-cell scheduled packets", DST, aborted));
    tb_top.env.close("top_sched_late_count", 0, MIN_CHECKED);
  end
endmodule
