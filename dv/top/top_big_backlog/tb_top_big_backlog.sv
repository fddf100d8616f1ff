// A flow whose requests report a backlog of 3,000 cells still gets extra grants

module tb_top_big_backlog;
  import rsf_tb_pkg::*;

  localparam int DEST = 0;
  localparam int SOURCE = 1;
  localparam int CLASS_ID = 0;
  localparam int PLANE_LATENCY = 50;
  localparam int VOQ_CAP = 2000;
  localparam int CONTROL_PACKETS = 1900;
  localparam int BIG_PACKETS = 3000;
  localparam int REPORTED_BACKLOG = 3000;
  localparam int WARMUP_CYCLES = 1_000;
  localparam int COUNT_CYCLES = 6_000;

  // The specification bounds no latency inside an endpoint, from a cell's arrival to the grant
  // it frees or from a grant to the source's go, so no least rate follows for a flow with extra
  // grants. What does follow is a ceiling for completion grants alone. Each gives one 4-cell unit
  // and needs the request that shows the source out of credit, so two grants are a round trip of
  // at least two plane transits with their cells apart, 2 * (50 + 17) = 134 cycles. Over 6,000
  // cycles that is 45 units, 180 cells, on top of the 64 cells the window can hold at the start.
  // Each run must move more than those 244 cells, and the run with the backlog of 3,000 at least
  // 90% of what the control run moved.
  localparam int ROUND_TRIP_MIN = 2 * (PLANE_LATENCY + RSF_CELL_BEATS - 1);
  localparam int COMPLETION_CEILING =
      RSF_WINDOW + RSF_GRANT_UNIT * ((COUNT_CYCLES + ROUND_TRIP_MIN - 1) / ROUND_TRIP_MIN);
  localparam real MIN_RATIO = 0.9;

  longint control_moved = -1;

  function automatic longint arrived_cells();
    longint total = 0;
    for (int p = 0; p < TB_NUM_PLANES; p++) total += tb_top.h.plane[p].data_out[DEST][SOURCE];
    return total;
  endfunction

  // The cell buffer holds 2,048 cells, fewer than the backlog under test, so the planes raise the
  // backlog that the source's requests report while the VOQ holds what the buffer allows
  task automatic measure(string name, int packets, int reported);
    longint start_cells;
    longint moved;
    longint rewrites = 0;
    for (int p = 0; p < TB_NUM_PLANES; p++) tb_top.h.plane[p].backlog_report[SOURCE][DEST][CLASS_ID] = reported;
    for (int n = 0; n < packets; n++) void'(tb_top.h.drv[SOURCE].send(DEST, CLASS_ID, RSF_MIN_PKT_BYTES));
    tb_top.h.wait_cycles(WARMUP_CYCLES);

    start_cells = arrived_cells();
    tb_top.h.wait_cycles(COUNT_CYCLES);
    moved = arrived_cells() - start_cells;
    $display("%s: %0d cells of ep%0d c%0d reached ep%0d in %0d cycles, request backlog %0d (%s), completion grants alone give at most %0d",
             name, moved, SOURCE, CLASS_ID, DEST, COUNT_CYCLES,
             tb_top.h.model.last_req[rsf_flow(SOURCE, DEST, CLASS_ID)].backlog,
             reported < 0 ? "as queued" : "raised on the planes", COMPLETION_CEILING);
    for (int p = 0; p < TB_NUM_PLANES; p++) rewrites += tb_top.h.plane[p].backlog_rewrites;
    if (reported >= 0 && rewrites == 0) tb_top.h.sb.error($sformatf("%s: no request had its backlog raised", name));
    if (moved <= COMPLETION_CEILING)
      tb_top.h.sb.error($sformatf(
          "%s: %0d cells moved in %0d cycles, no more than completion grants alone can give (%0d)",
          name, moved, COUNT_CYCLES, COMPLETION_CEILING));
    if (reported < 0) control_moved = moved;
    else if (real'(moved) < MIN_RATIO * real'(control_moved))
      tb_top.h.sb.error($sformatf(
          "%s: %0d cells moved, fewer than %0.0f%% of the %0d cells with the real backlog", name,
          moved, 100.0 * MIN_RATIO, control_moved));

    for (int p = 0; p < TB_NUM_PLANES; p++) tb_top.h.plane[p].backlog_report[SOURCE][DEST][CLASS_ID] = -1;
    tb_top.h.wait_quiescent(100_000, 2 * tb_top.h.cfg.refresh + 512);
  endtask

  initial if (tb_top.h.selected("top_big_backlog")) begin
    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 400_000;
    for (int p = 0; p < TB_NUM_PLANES; p++) begin
      tb_top.h.plane[p].lat_min = PLANE_LATENCY;
      tb_top.h.plane[p].lat_max = PLANE_LATENCY;
    end
    tb_top.h.bring_up();
    tb_top.h.write_reg(SOURCE, RSF_REG_VOQ_CAP, VOQ_CAP);

    measure("backlog below 2,048", CONTROL_PACKETS, -1);
    measure("backlog 3,000", BIG_PACKETS, REPORTED_BACKLOG);

    tb_top.h.final_checks(1, 1);
    tb_top.h.finish("top_big_backlog");
  end
endmodule
