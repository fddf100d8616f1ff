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

  // A grant's round trip is at most two plane transits with their cell times plus 264 cycles for
  // the control cell spacing, slot waits and the pipelines at both ends. The 64-cell window then
  // moves at least COUNT_CYCLES / ROUND_TRIP_MAX * 64 = 960 cells, below what the links (1,333)
  // and the default token bucket (1,500) allow. We require half of it. Completion grants alone
  // give one 4-cell unit per round trip of at least 136 cycles, at most 176 cells.
  localparam int ROUND_TRIP_MAX = 2 * (PLANE_LATENCY + RSF_CELL_BEATS) + 264;
  localparam int MIN_CELLS = COUNT_CYCLES / ROUND_TRIP_MAX * RSF_WINDOW / 2;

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
    $display("%s: %0d cells of ep%0d c%0d reached ep%0d in %0d cycles, request backlog %0d (%s), at least %0d expected",
             name, moved, SOURCE, CLASS_ID, DEST, COUNT_CYCLES,
             tb_top.h.model.last_req[rsf_flow(SOURCE, DEST, CLASS_ID)].backlog,
             reported < 0 ? "as queued" : "raised on the planes", MIN_CELLS);
    for (int p = 0; p < TB_NUM_PLANES; p++) rewrites += tb_top.h.plane[p].backlog_rewrites;
    if (reported >= 0 && rewrites == 0) tb_top.h.sb.error($sformatf("%s: no request had its backlog raised", name));
    if (moved < MIN_CELLS)
      tb_top.h.sb.error($sformatf(
          "%s: %0d cells moved in %0d cycles with 50-cycle planes, the 64-cell window gives at least %0d",
          name, moved, COUNT_CYCLES, MIN_CELLS));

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
