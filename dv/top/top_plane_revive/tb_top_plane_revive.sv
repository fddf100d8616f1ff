// A dead plane returns to service without a reset and carries its share of the load again

module tb_top_plane_revive;
  import rsf_tb_pkg::*;

  localparam int PLANE = 2;
  localparam int WINDOW = 2048;
  localparam int WINDOWS = 4;
  localparam real TARGET_GBPS = 4.0;
  localparam int MIN_SHARE_PCT = 15;

  initial if (tb_top.h.selected("top_plane_revive")) begin
    longint kill_time;
    longint cells_before[TB_NUM_PLANES];
    longint cells_total;
    longint cells_plane;
    real worst;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 700_000;
    tb_top.h.bring_up();
    fork
      tb_top.h.keep_loaded(16'hF, 40, 4'hF);
    join_none
    tb_top.h.wait_cycles(2_000);

    // The fabric settles on three planes before the plane returns, so the rate windows see
    // only the revival
    tb_top.h.kill_mid_packet(PLANE, 4_000, kill_time);
    tb_top.h.wait_cycles(2 * tb_top.h.cfg.refresh);
    for (int e = 0; e < TB_NUM_EP; e++)
    tb_top.h.wait_planes(e, 4'hF & ~(4'h1 << PLANE), 4 * tb_top.h.cfg.ka_timeout);
    tb_top.h.wait_cycles(2 * tb_top.h.cfg.refresh);

    tb_top.h.plane[PLANE].revive();
    $display("plane %0d revived at cycle %0d", PLANE, tb_top.h.cycle);
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.wait_planes(e, 4'hF, 8 * tb_top.h.cfg.ka_timeout);

    // Rate and the revived plane's share of data cells, over the same windows
    for (int p = 0; p < TB_NUM_PLANES; p++) cells_before[p] = tb_top.h.plane[p].data_in_cells;
    tb_top.h.worst_rate(16'hF, WINDOW, WINDOWS, worst);
    cells_total = 0;
    for (int p = 0; p < TB_NUM_PLANES; p++)
    cells_total += tb_top.h.plane[p].data_in_cells - cells_before[p];
    cells_plane = tb_top.h.plane[PLANE].data_in_cells - cells_before[PLANE];
    $display("after revival: slowest endpoint %0.2f Gb/s over %0d-cycle windows, plane %0d carried %0d of %0d data cells",
             worst, WINDOW, PLANE, cells_plane, cells_total);
    tb_top.h.load_on = 0;
    if (worst < TARGET_GBPS)
      tb_top.h.sb.error($sformatf("rate on four planes %0.2f Gb/s, below %0.1f", worst, TARGET_GBPS));
    if (cells_plane * 100 < cells_total * MIN_SHARE_PCT)
      tb_top.h.sb.error($sformatf("revived plane carried %0d of %0d data cells", cells_plane, cells_total));

    tb_top.h.wait_quiescent(400_000, 2 * tb_top.h.cfg.refresh + 512);
    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_plane_revive");
  end
endmodule
