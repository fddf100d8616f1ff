// Sustained rate per endpoint on three planes with uniform 64 to 1,500-byte packets

module tb_top_throughput;
  import rsf_tb_pkg::*;

  localparam int PACKETS_PER_SOURCE = 600;
  localparam int WARMUP_CYCLES = 8_000;
  localparam int WINDOW_CYCLES = 24_000;
  localparam real CLOCK_HZ = 64.0e6;
  localparam real TARGET_GBPS = 4.0;


  initial if (tb_top.h.selected("top_throughput")) begin
    longint start_bytes[TB_NUM_EP];
    longint data_cells;
    longint ctrl_cells;
    real rate[TB_NUM_EP];
    real worst;
    bit starved;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 600_000;
    tb_top.h.cfg.plane_mask = 4'h7;
    tb_top.h.bring_up();

    for (int e = 0; e < TB_NUM_EP; e++)
    tb_top.h.queue_random(e, PACKETS_PER_SOURCE, RSF_MIN_PKT_BYTES, 1500, 16'hF, 4'hF);

    // Measurement window after the queues have filled
    tb_top.h.wait_cycles(WARMUP_CYCLES);
    for (int e = 0; e < TB_NUM_EP; e++) start_bytes[e] = tb_top.h.sb.delivered_bytes[e];
    tb_top.h.model.clear_link_counts();
    tb_top.h.wait_cycles(WINDOW_CYCLES);

    worst   = 1.0e9;
    starved = 0;
    for (int e = 0; e < TB_NUM_EP; e++) begin
      rate[e] = real'(tb_top.h.sb.delivered_bytes[e] - start_bytes[e]) * 8.0 * CLOCK_HZ / real'(WINDOW_CYCLES) / 1.0e9;
      if (rate[e] < worst) worst = rate[e];
      if (tb_top.h.drv[e].idle()) starved = 1;
      $display("ep%0d: delivered %.3f Gb/s", e, rate[e]);
    end
    data_cells = 0;
    ctrl_cells = 0;
    for (int p = 0; p < TB_NUM_PLANES; p++) begin
      data_cells += tb_top.h.model.data_cells[p];
      ctrl_cells += tb_top.h.model.ctrl_cells[p];
    end
    $display("control-cell overhead %.2f%% (%0d control cells for %0d data cells)",
             data_cells == 0 ? 0.0 : 100.0 * real'(ctrl_cells) / real'(data_cells), ctrl_cells,
             data_cells);
    tb_top.h.print_link_stats();
    if (starved)
      $display("note: a host ran out of packets inside the window, so the rate is a lower bound");
    if (worst >= TARGET_GBPS) $display("TARGET throughput MET");
    else
      tb_top.h.sb.error(
          $sformatf("TARGET throughput MISSED %.3f Gb/s, below %.1f Gb/s", worst, TARGET_GBPS));

    tb_top.h.wait_quiescent(400_000, 2 * tb_top.h.cfg.refresh + 512);
    tb_top.h.final_checks(1, 1);
    tb_top.h.finish("top_throughput");
  end
endmodule
