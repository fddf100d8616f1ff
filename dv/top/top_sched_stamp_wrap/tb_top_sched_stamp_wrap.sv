// Single-cell scheduled cells released across the wrap of the 24-bit stamp

module tb_top_sched_stamp_wrap;
  import rsf_tb_pkg::*;

  // The load puts the wrap 3 superframes and 5,000 cycles after the lock, once traffic runs
  localparam longint WRAP_TIME = 48'h0034_0000_0000;
  localparam longint LOAD = WRAP_TIME - 3 * RSF_SF_CYCLES - 5_000;
  localparam int NEAR_WRAP = 8;
  // Each destination gets one packet per 28 cycles on average, below the one cell per 24 cycles
  // that its odd slots carry once the slots within 8 cycles of a VOQ's last cell are skipped
  localparam int SCHED_GAP = 14;
  localparam int PART = 256;
  localparam int FREE_SLOT = 7;
  localparam int MIN_NEAR = 1;
  localparam int MIN_CHECKED = 500;

  bit watching;
  bit in_packet[TB_NUM_EP];
  int near_wrap;

  // First beats of scheduled cells due within NEAR_WRAP cycles of the wrap, at any endpoint
  always @(posedge tb_top.h.clk) begin
    if (watching) begin
      for (int e = 0; e < TB_NUM_EP; e++) begin
        if (tb_top.h.m_axis_tvalid[e] !== 1'b1 || tb_top.h.m_axis_tready[e] !== 1'b1) continue;
        if (tb_top.h.m_axis_tdest[e] != tb_top.env.SCHED_CLASS) continue;
        if (!in_packet[e]) begin
          automatic longint at = tb_top.h.model.time_at(tb_top.h.cycle);
          if (at >= WRAP_TIME - NEAR_WRAP && at <= WRAP_TIME + NEAR_WRAP) begin
            near_wrap++;
            $display("ep%0d: scheduled cell from ep%0d released %0d cycles from the stamp wrap", e,
                     tb_top.h.m_axis_tid[e], at - WRAP_TIME);
          end
        end
        in_packet[e] = !tb_top.h.m_axis_tlast[e];
      end
    end
  end

  initial if (tb_top.h.selected("top_sched_stamp_wrap")) begin
    longint wrap_cycle;
    longint stop;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 400_000;
    tb_top.env.delay = 1_024;
    tb_top.env.part = PART;
    tb_top.env.load_value = LOAD;
    tb_top.env.skew_planes(40);

    // Every endpoint sends to two others in 7 of every 8 slots on each plane
    for (int e = 0; e < TB_NUM_EP; e++)
    for (int p = 0; p < TB_NUM_PLANES; p++)
    for (int s = 0; s < RSF_SLOTS; s++)
    if (s % 8 != FREE_SLOT)
      tb_top.env.wanted[e].entry[p][s] = tb_top.env.entry(s % 2 == 0 ? e ^ 1 : e ^ 3,
                                                          tb_top.env.SCHED_CLASS);
    tb_top.env.setup();

    wrap_cycle = tb_top.h.model.edge_at(WRAP_TIME, 0);
    $display("stamp wrap due in cycle %0d, now %0d", wrap_cycle, tb_top.h.cycle);
    if (wrap_cycle < tb_top.h.cycle + 2 * tb_top.env.delay)
      tb_top.h.sb.error("set-up took too long, the stamp wrap comes before traffic runs");

    watching = 1;
    stop = wrap_cycle + 2 * tb_top.env.delay;
    for (int e = 0; e < TB_NUM_EP; e++) begin
      automatic int ep = e;
      fork
        tb_top.env.feed(ep, stop, 16'h0, RSF_MIN_PKT_BYTES, RSF_MIN_PKT_BYTES,
                        (16'h1 << (ep ^ 1)) | (16'h1 << (ep ^ 3)), 100, SCHED_GAP, 1);
      join_none
    end
    wait fork;
    tb_top.env.drain();
    watching = 0;
    $display("%0d scheduled cells released within %0d cycles of the stamp wrap", near_wrap, NEAR_WRAP);
    if (near_wrap < MIN_NEAR)
      tb_top.h.sb.error($sformatf("no scheduled cell was released within %0d cycles of the stamp wrap",
                                  NEAR_WRAP));
    tb_top.env.close("top_sched_stamp_wrap", 1, MIN_CHECKED);
  end
endmodule
