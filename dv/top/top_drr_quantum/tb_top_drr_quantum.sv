// Two backlogged GC classes with quanta 16 and 4 share the destination's token bucket 4 to 1

module tb_top_drr_quantum;
  import rsf_tb_pkg::*;

  localparam int DEST = 0;
  localparam int FIRST_SOURCE = 1;
  localparam int LAST_SOURCE = 2;
  localparam int BIG_CLASS = 0;
  localparam int SMALL_CLASS = 1;
  localparam int BIG_QUANTUM = 16;
  localparam int SMALL_QUANTUM = 4;
  localparam bit [31:0] QUANTUM_VALUE = 32'h0808_0000 | (SMALL_QUANTUM << 8) | BIG_QUANTUM;
  localparam int DRAIN_MIN = 32;
  localparam int DRAIN_MAX = 64;
  localparam int PLANE_LATENCY = 30;
  localparam int BACKLOG_CELLS = 200;
  localparam int WARMUP_CYCLES = 4_000;
  localparam int COUNT_CYCLES = 60_000;
  localparam int SAMPLE = 256;

  // Over the count the bucket grants at least DRAIN_MIN * 60,000 / 1,024 = 1,875 cells. Each
  // window's deficit stays within one quantum plus one completion grant (two units) of zero, so
  // the two classes, with two windows each, are off their 16:4 split by at most
  // 2 * 2 * (16 + 8) = 96 cells, 5% of the total. We allow 6%.
  localparam real EXPECTED_SHARE = real'(BIG_QUANTUM) / real'(BIG_QUANTUM + SMALL_QUANTUM);
  localparam real TOLERANCE = 0.06;

  bit feeding;

  // Cells of one class to the destination that the host or the VOQ still holds
  function automatic int waiting_cells(int src, int cls);
    int flow = rsf_flow(src, DEST, cls);
    int total = 0;
    foreach (tb_top.h.drv[src].queue[i])
    if (tb_top.h.drv[src].queue[i].cls == cls) total += tb_top.h.drv[src].queue[i].num_cells();
    foreach (tb_top.h.model.pending[flow][i])
    if (tb_top.h.model.pending[flow][i].pkt_no > tb_top.h.model.last_pkt[flow])
      total += tb_top.h.model.pending[flow][i].num_cells();
    return total;
  endfunction

  task automatic feed();
    while (feeding) begin
      for (int s = FIRST_SOURCE; s <= LAST_SOURCE; s++) begin
        while (waiting_cells(s, BIG_CLASS) < BACKLOG_CELLS)
        void'(tb_top.h.drv[s].send(DEST, BIG_CLASS, $urandom_range(4 * RSF_CELL_BYTES, RSF_MIN_PKT_BYTES)));
        while (waiting_cells(s, SMALL_CLASS) < BACKLOG_CELLS)
        void'(tb_top.h.drv[s].send(DEST, SMALL_CLASS, $urandom_range(4 * RSF_CELL_BYTES, RSF_MIN_PKT_BYTES)));
      end
      tb_top.h.wait_cycles(64);
    end
  endtask

  initial if (tb_top.h.selected("top_drr_quantum")) begin
    int drain_rate;
    int last_limit[TB_NUM_EP][RSF_NUM_CLASSES];
    longint granted[RSF_NUM_CLASSES];
    longint total;
    real share;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 300_000;
    for (int p = 0; p < TB_NUM_PLANES; p++) begin
      tb_top.h.plane[p].lat_min = PLANE_LATENCY;
      tb_top.h.plane[p].lat_max = PLANE_LATENCY;
    end
    tb_top.h.bring_up();
    drain_rate = $urandom_range(DRAIN_MAX, DRAIN_MIN);
    tb_top.h.write_reg(DEST, RSF_REG_QUANTUM, QUANTUM_VALUE);
    tb_top.h.write_reg(DEST, RSF_REG_DRAIN_RATE, drain_rate);
    $display("ep%0d: QUANTUM %08x, DRAIN_RATE %0d", DEST, QUANTUM_VALUE, drain_rate);

    feeding = 1;
    fork
      feed();
    join_none
    tb_top.h.wait_cycles(WARMUP_CYCLES);

    // Granted cells are the advances of the limits the sources receive
    for (int s = FIRST_SOURCE; s <= LAST_SOURCE; s++)
    for (int c = 0; c < RSF_NUM_CLASSES; c++) last_limit[s][c] = tb_top.h.model.limit[rsf_flow(s, DEST, c)];
    foreach (granted[c]) granted[c] = 0;
    repeat (COUNT_CYCLES / SAMPLE) begin
      tb_top.h.wait_cycles(SAMPLE);
      for (int s = FIRST_SOURCE; s <= LAST_SOURCE; s++)
      for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
        automatic int flow = rsf_flow(s, DEST, c);
        automatic int advance = rsf_seq_diff(tb_top.h.model.limit[flow], last_limit[s][c]);
        if (!tb_top.h.model.limit_valid[flow]) continue;
        if (advance < RSF_SEQ_HALF) granted[c] += advance;
        last_limit[s][c] = tb_top.h.model.limit[flow];
      end
    end
    feeding = 0;

    total = granted[BIG_CLASS] + granted[SMALL_CLASS];
    share = total == 0 ? 0.0 : real'(granted[BIG_CLASS]) / real'(total);
    $display("granted over %0d cycles: c%0d %0d cells, c%0d %0d cells, share of c%0d %.3f, expected %.3f +/- %.2f",
             COUNT_CYCLES, BIG_CLASS, granted[BIG_CLASS], SMALL_CLASS, granted[SMALL_CLASS],
             BIG_CLASS, share, EXPECTED_SHARE, TOLERANCE);
    if (total < longint'(DRAIN_MIN) * COUNT_CYCLES / 1024 / 2)
      tb_top.h.sb.error($sformatf("only %0d cells granted in %0d cycles, the windows were not backlogged",
                                  total, COUNT_CYCLES));
    if (share < EXPECTED_SHARE - TOLERANCE || share > EXPECTED_SHARE + TOLERANCE)
      tb_top.h.sb.error($sformatf(
          "c%0d with quantum %0d got %.3f of the granted cells, deficit round robin gives %.3f +/- %.2f",
          BIG_CLASS, BIG_QUANTUM, share, EXPECTED_SHARE, TOLERANCE));

    tb_top.h.write_reg(DEST, RSF_REG_DRAIN_RATE, RSF_DEF_DRAIN_RATE);
    tb_top.h.wait_quiescent(100_000, 2 * tb_top.h.cfg.refresh + 512);
    tb_top.h.final_checks(1, 1);
    tb_top.h.finish("top_drr_quantum");
  end
endmodule
