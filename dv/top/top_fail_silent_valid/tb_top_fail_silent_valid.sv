// Fail-silent outputs in the first cycle of fault, with a beat held on m_axis

module tb_top_fail_silent_valid;
  import rsf_tb_pkg::*;

  localparam int VICTIM = 1;
  localparam int PACKETS = 60;
  localparam int WARM_CYCLES = 3_000;
  localparam int HOLD_LIMIT = 4_000;
  localparam int FAULT_LIMIT = 4_000;
  localparam int SILENT_CYCLES = 64;
  localparam bit [15:0] ALL_EP = 16'hF;
  localparam bit [3:0] ALL_CLASSES = 4'hF;

  initial if (tb_top.h.selected("top_fail_silent_valid")) begin
    longint start;
    bit valid_before;
    bit ready_before;
    bit seen;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 200_000;
    tb_top.h.bring_up();
    for (int e = 0; e < TB_NUM_EP; e++)
    tb_top.h.queue_random(e, PACKETS, RSF_MIN_PKT_BYTES, 1500, ALL_EP, ALL_CLASSES);
    tb_top.h.wait_cycles(WARM_CYCLES);

    // The host stops taking beats, so m_axis_tvalid stays high on a held beat
    tb_top.h.mon[VICTIM].ready_pct = 0;
    start = tb_top.h.cycle;
    do begin
      @(posedge tb_top.h.clk);
      #1;
    end while (tb_top.h.m_axis_tvalid[VICTIM] !== 1'b1 && tb_top.h.cycle - start < HOLD_LIMIT);
    if (tb_top.h.m_axis_tvalid[VICTIM] !== 1'b1)
      tb_top.h.sb.error($sformatf("ep%0d: no beat offered on m_axis to hold", VICTIM));
    tb_top.h.wait_cycles(8);
    if (tb_top.h.drv[VICTIM].idle()) tb_top.h.queue_random(VICTIM, 4, 1_000, 1500, ALL_EP, ALL_CLASSES);

    // Latent fault; every output named by fail-silent is low in the first cycle of fault
    tb_top.h.cfg.latent_fault[VICTIM] = 1;
    start = tb_top.h.cycle;
    seen = 0;
    valid_before = 0;
    ready_before = 0;
    while (!seen && tb_top.h.cycle - start < FAULT_LIMIT) begin
      @(posedge tb_top.h.clk);
      #1;
      if (tb_top.h.fault[VICTIM] === 1'b1) begin
        seen = 1;
        $display("ep%0d: fault rose at cycle %0d, the cycle before had m_axis_tvalid %b, s_axis_tready %b",
                 VICTIM, tb_top.h.cycle, valid_before, ready_before);
        if (tb_top.h.s_axis_tready[VICTIM] !== 1'b0 || tb_top.h.m_axis_tvalid[VICTIM] !== 1'b0 ||
            tb_top.h.pl_tx_valid[VICTIM] !== '0)
          tb_top.h.sb.error($sformatf(
                            "ep%0d: first cycle of fault has s_axis_tready %b, m_axis_tvalid %b, pl_tx_valid %b, all must be low",
                            VICTIM, tb_top.h.s_axis_tready[VICTIM], tb_top.h.m_axis_tvalid[VICTIM],
                            tb_top.h.pl_tx_valid[VICTIM]));
        if (!valid_before)
          tb_top.h.sb.error("m_axis_tvalid was low before the fault, so the held beat was not tested");
      end
      valid_before = tb_top.h.m_axis_tvalid[VICTIM] === 1'b1;
      ready_before = tb_top.h.s_axis_tready[VICTIM] === 1'b1;
    end
    if (!seen) tb_top.h.sb.error($sformatf("ep%0d: fault never rose with latent_fault high", VICTIM));
    tb_top.h.check_silent(VICTIM, SILENT_CYCLES);
    tb_top.h.finish("top_fail_silent_valid");
  end
endmodule
