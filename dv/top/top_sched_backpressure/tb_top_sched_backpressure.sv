// m_axis_tready low in the cycle before a due scheduled cell drops exactly that cell

module tb_top_sched_backpressure;
  import rsf_tb_pkg::*;

  localparam int SOURCE = 0;
  localparam int DEST = 1;
  localparam int SINGLE_EVENTS = 4;
  localparam int MIDDLE_EVENTS = 2;
  localparam int TRIES_PER_EVENT = 12;

  int next_index;
  longint last_due;
  longint traffic_end;


  // Next scheduled cell from SOURCE to DEST that fits: a single-cell packet, or the middle cell of
  // a 3-cell packet whose last cell is already on its way
  function automatic rsf_sched_cell find_target(bit middle);
    while (next_index < tb_top.h.model.sched_list.size()) begin
      rsf_sched_cell c = tb_top.h.model.sched_list[next_index];
      next_index++;
      if (c.src != SOURCE || c.dst != DEST || c.stamp_time < 0) continue;
      if (c.release_time - tb_top.h.model.time_at(tb_top.h.cycle) < 256) continue;
      if (!middle && c.len == RSF_MIN_PKT_BYTES) return c;
      if (middle && c.cell_no == 1 && c.len > 2 * RSF_CELL_BYTES) return c;
    end
    return null;
  endfunction

  // tready low in exactly cycle due - 1: the host monitor sets it one edge ahead
  task automatic hold_before(longint due);
    do @(negedge tb_top.h.clk); while (tb_top.h.cycle < due - 2);
    tb_top.h.mon[DEST].ready_pct = 0;
    @(negedge tb_top.h.clk);
    tb_top.h.mon[DEST].ready_pct = 100;
  endtask

  // With a beat waiting in the cycle before, the cell must be dropped. With the port idle both
  // outcomes pass, so only the events with a beat waiting count toward the test.
  task automatic one_event(bit middle, inout int counted);
    rsf_sched_cell c = null;
    rsf_sched_cell last = null;
    longint due;
    longint key;
    while (c == null) begin
      if (tb_top.h.cycle > traffic_end - RSF_SF_CYCLES / 4) return;
      tb_top.h.wait_cycles(8);
      c = find_target(middle);
    end
    if (middle) begin
      key = tb_top.h.model.sched_key(c.src, c.dst, c.cls, c.pkt_no, 2);
      while (!tb_top.h.model.sched_cells.exists(key)) tb_top.h.wait_cycles(1);
      last = tb_top.h.model.sched_cells[key];
    end
    due = tb_top.h.model.edge_at(c.release_time, tb_top.h.cycle);
    hold_before(due);
    last_due = due;
    tb_top.h.wait_cycles(8);
    if (!c.held_off) begin
      $display("cell %0d of packet %0d due in cycle %0d: port idle in the cycle before", c.cell_no,
               c.pkt_no, due);
      return;
    end
    counted++;
    if (c.shown >= 0)
      tb_top.h.sb.error($sformatf("cell %0d of packet %0d due in cycle %0d left although held off",
                                  c.cell_no, c.pkt_no, due));
    if (middle) begin
      while (tb_top.h.cycle <= last.due + 4) tb_top.h.wait_cycles(1);
      if (!last.abort_seen)
        tb_top.h.sb.error($sformatf("no abort beat in cycle %0d for packet %0d", last.due,
                                    c.pkt_no));
    end
    $display("cell %0d of packet %0d held off at cycle %0d", c.cell_no, c.pkt_no, due);
  endtask

  initial if (tb_top.h.selected("top_sched_backpressure")) begin
    longint stop;
    int later;
    int singles;
    int middles;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 500_000;
    tb_top.env.delay = 1_024;
    tb_top.env.skew_planes(40);
    for (int e = 0; e < TB_NUM_EP; e++)
    for (int p = 0; p < TB_NUM_PLANES; p++)
    for (int s = 0; s < RSF_SLOTS; s += 2)
    tb_top.env.wanted[e].entry[p][s] = tb_top.env.entry(e ^ 1, tb_top.env.SCHED_CLASS);
    tb_top.env.setup();
    next_index = tb_top.h.model.sched_list.size();

    stop = tb_top.h.cycle + 5 * RSF_SF_CYCLES;
    traffic_end = stop;
    for (int e = 0; e < TB_NUM_EP; e++) begin
      automatic int ep = e;
      fork
        tb_top.env.feed(ep, stop, 16'h1 << (ep ^ 1), RSF_MIN_PKT_BYTES, 1500, 16'h1 << (ep ^ 1),
                        50, 40, 3);
      join_none
    end

    // Events until enough of each kind had a beat waiting, with a bound on the tries. The port
    // carries a beat in well under half of the cycles, so most single events find it idle.
    tb_top.h.wait_cycles(4_096);
    singles = 0;
    middles = 0;
    for (int n = 0; n < TRIES_PER_EVENT * SINGLE_EVENTS && singles < SINGLE_EVENTS; n++)
      one_event(0, singles);
    for (int n = 0; n < TRIES_PER_EVENT * MIDDLE_EVENTS && middles < MIDDLE_EVENTS; n++)
      one_event(1, middles);
    if (singles < SINGLE_EVENTS || middles < MIDDLE_EVENTS)
      tb_top.h.sb.error($sformatf("only %0d single and %0d middle cells held off with a beat waiting",
                                  singles, middles));
    wait fork;
    tb_top.env.drain();

    // Cells of the stream after the last event still left on time
    later = 0;
    foreach (tb_top.h.model.sched_list[i]) begin
      automatic rsf_sched_cell c = tb_top.h.model.sched_list[i];
      if (c.src == SOURCE && c.dst == DEST && c.sent > last_due && c.shown >= 0)
        later++;
    end
    $display("stream cells shown after the last held-off cell: %0d", later);
    if (tb_top.h.sb.abort_edges.size() < MIDDLE_EVENTS || later == 0)
      tb_top.h.sb.error($sformatf("%0d abort beats and %0d later cells", tb_top.h.sb.abort_edges.size(),
                                  later));
    tb_top.env.close("top_sched_backpressure", 1, 200);
  end
endmodule
