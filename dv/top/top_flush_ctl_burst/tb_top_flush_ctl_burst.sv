// Control cells from fifteen peers keep arriving while the queues of a lost peer are flushed

module tb_top_flush_ctl_burst;
  import rsf_tb_pkg::*;

  `include "top_stand_ins.svh"

  localparam int LOST = 1;
  localparam int ROUNDS = 3;
  localparam int MIN_LEN = 1024;
  localparam int MAX_LEN = 2048;
  localparam int PORT_DEPTH = 6;
  localparam int POLL = 16;

  // Every endpoint keeps REFRESH at 320 or more, so that no peer counts this endpoint lost while
  // its control cells wait behind data. The grants for our traffic add cells between refreshes.
  localparam int REFRESH_MIN = 320;
  localparam int REFRESH_MAX = 400;

  localparam int STAND_IN_GAP_MIN = 100;
  localparam int STAND_IN_GAP_MAX = 180;

  // The lost peer grants slowly between rounds, so the flush has hundreds of cells to walk
  localparam int FILL_DRAIN_RATE = 32;
  localparam int FILL_CELLS = 600;
  localparam int MIN_FLUSHED = 400;

  // A lost grant or request is repaired by the next refresh of the peer, within one refresh and
  // two plane transits. A backlogged flow to a live peer that moves no cell for this long has lost
  // more than that.
  localparam int STALL_LIMIT = 2048;

  bit feeding;
  bit feed_lost;
  bit tracking;
  int gap_min = STAND_IN_GAP_MIN;
  int gap_max = STAND_IN_GAP_MAX;

  // Packets for the lost peer, and the newest packet number of each class seen leaving this
  // endpoint
  rsf_packet to_lost[$];
  int flushed_packets;
  int started[RSF_NUM_CLASSES];

  // Control cells into this endpoint, taken from its receive pins
  bit active;
  longint ctrl_arrived;
  longint ctrl_times[$];
  int ctrl_sources[$];

  always @(posedge tb_top.h.clk)
    if (active)
      for (int p = 0; p < TB_NUM_PLANES; p++) begin
        automatic int beat = rx_word(p);
        if (beat == RSF_CELL_BEATS - 1) begin
          automatic rsf_hdr_t h = rsf_decode_hdr(rx_hdr[p]);
          if (h.kind == RSF_KIND_CTRL && h.dst == SOURCE) begin
            ctrl_arrived++;
            if (tracking) begin
              ctrl_times.push_back(tb_top.h.cycle);
              ctrl_sources.push_back(h.src);
            end
          end
        end
      end

  // Cells this endpoint sends: requests and grants for the stand-ins, and the packets for the
  // lost peer that have started
  task automatic watch_sent();
    rsf_cell cells[$];
    longint starts[$];
    foreach (started[c]) started[c] = -1;
    while (stand_ins_on) begin
      tb_top.h.wait_cycles(1);
      tb_top.h.take_sent(SOURCE, cells, starts);
      foreach (cells[i]) begin
        rsf_hdr_t h = rsf_decode_hdr(cells[i].hdr);
        if (h.kind == RSF_KIND_CTRL && h.dst >= FIRST_STAND_IN) note_control(h.dst, cells[i].payload);
        if (h.kind == RSF_KIND_CREDIT && h.dst == LOST && h.sop) begin
          int src, dst, cls, pkt_no, len, cell_no;
          if (rsf_parse_tag(cells[i].payload, src, dst, cls, pkt_no, len, cell_no) &&
              pkt_no > started[h.cls])
            started[h.cls] = pkt_no;
        end
      end
    end
  endtask

  // A stand-in answers a sync with a grant at the reported next_seq
  function automatic void note_control(int peer, bit [RSF_CELL_BITS-1:0] payload);
    follow_lanes(peer, payload);
  endfunction

  task automatic feed();
    while (feeding) begin
      while (tb_top.h.drv[SOURCE].queue.size() < PORT_DEPTH) begin
        int dst = 2 + $urandom_range(1);
        rsf_packet p;
        if (feed_lost && $urandom_range(2) != 0) dst = LOST;
        p = tb_top.h.drv[SOURCE].send(dst, $urandom_range(RSF_NUM_CLASSES - 1),
                                      $urandom_range(MAX_LEN, MIN_LEN));
        if (dst == LOST) to_lost.push_back(p);
      end
      tb_top.h.wait_cycles(POLL);
    end
  endtask

  function automatic bit lost_packet_on_port();
    rsf_host_driver drv = tb_top.h.drv[SOURCE];
    if (drv.current != null && drv.current.dst == LOST) return 1;
    foreach (drv.queue[i]) if (drv.queue[i].dst == LOST) return 1;
    return 0;
  endfunction

  // Cells of packets for the lost peer that ingress has taken and that have not started
  function automatic int queued_for_lost();
    int total = 0;
    foreach (to_lost[i])
    if (to_lost[i].accept_time != 0 && !to_lost[i].must_lose &&
        to_lost[i].pkt_no > started[to_lost[i].cls])
      total += to_lost[i].num_cells();
    return total;
  endfunction

  // While the peer is lost, every packet for it that has been taken and not started is flushed
  function automatic int mark_flushed();
    int cells = 0;
    foreach (to_lost[i]) begin
      rsf_packet p = to_lost[i];
      if (p.accept_time == 0 || p.must_lose || p.pkt_no <= started[p.cls]) continue;
      p.must_lose = 1;
      flushed_packets++;
      p.loss_reason = "flushed while its destination was lost";
      cells += p.num_cells();
    end
    return cells;
  endfunction

  function automatic longint cells_to(int peer);
    longint total = 0;
    for (int p = 0; p < TB_NUM_PLANES; p++) total += tb_top.h.plane[p].data_out[peer][SOURCE];
    return total;
  endfunction

  function automatic bit backlogged_to(int peer);
    for (int c = 0; c < RSF_NUM_CLASSES; c++)
    if (tb_top.h.model.pending[rsf_flow(SOURCE, peer, c)].size() != 0) return 1;
    return 0;
  endfunction

  // Every control cell that reached the receive pins passed the filter, so RX_CTRL counts each of
  // them
  task automatic check_rx_ctrl(string when, int offset);
    int value;
    quiet_read(RSF_REG_RX_CTRL, value);
    $display("%s: RX_CTRL %0d, %0d control cells reached the receive pins", when, value - offset,
             ctrl_arrived);
    if (value - offset != ctrl_arrived)
      tb_top.h.sb.error($sformatf(
          "%s: RX_CTRL counts %0d control cells, but %0d passed the receive filter", when,
          value - offset, ctrl_arrived));
  endtask

  // Control arrivals from every peer but the lost one while it was lost
  function automatic void report_rate(int round, longint window_start, longint window_end);
    longint last[RSF_NUM_EP];
    longint closest[RSF_NUM_EP];
    int count[RSF_NUM_EP];
    int total = 0;
    int senders = 0;
    longint tightest = -1;
    foreach (last[e]) begin
      last[e] = -1;
      closest[e] = -1;
    end
    foreach (ctrl_times[i]) begin
      int src = ctrl_sources[i];
      if (ctrl_times[i] < window_start || ctrl_times[i] >= window_end || src == LOST) continue;
      if (last[src] >= 0 && (closest[src] < 0 || ctrl_times[i] - last[src] < closest[src]))
        closest[src] = ctrl_times[i] - last[src];
      last[src] = ctrl_times[i];
      count[src]++;
      total++;
    end
    for (int e = 0; e < EP_COUNT; e++) begin
      if (count[e] == 0) continue;
      senders++;
      if (closest[e] >= 0 && (tightest < 0 || closest[e] < tightest)) tightest = closest[e];
      $display("round %0d: ep%0d sent %0d control cells, one every %0d cycles, closest %0d apart",
               round, e, count[e], (window_end - window_start) / count[e], closest[e]);
    end
    $display("round %0d: %0d peers sent %0d control cells in %0d cycles, one every %0.1f cycles, closest pair of one peer %0d apart",
             round, senders, total, window_end - window_start, total == 0 ? 0.0 : real'(window_end - window_start) / real'(total),
             tightest);
    ctrl_times.delete();
    ctrl_sources.delete();
  endfunction

  task automatic lose_peer(int round, output int expected);
    int flush_start;
    int value;
    int queued;
    longint start;
    longint declared;
    longint last_move[TB_NUM_EP];
    longint moved[TB_NUM_EP];
    bit stalled[TB_NUM_EP];

    // Fill
    expected = 0;
    start = tb_top.h.cycle;
    while (queued_for_lost() < FILL_CELLS && tb_top.h.cycle - start < 40_000) tb_top.h.wait_cycles(64);
    queued = queued_for_lost();
    read_flush(flush_start);
    tb_top.h.hold_ctrl(LOST, SOURCE);
    $display("round %0d: ep%0d silent toward ep%0d from cycle %0d, %0d cells queued for it", round,
             LOST, SOURCE, tb_top.h.cycle, queued);

    // Silence until the flush starts
    start = tb_top.h.cycle;
    do begin
      tb_top.h.wait_cycles(POLL);
      read_flush(value);
    end while (value == flush_start && tb_top.h.cycle - start < 8 * REFRESH_MAX);
    if (value == flush_start) begin
      tb_top.h.sb.error($sformatf("round %0d: ING_FLUSH did not move in %0d cycles of silence", round,
                                  8 * REFRESH_MAX));
      tb_top.h.release_ctrl(LOST, SOURCE);
      return;
    end
    declared = tb_top.h.cycle;
    expected = mark_flushed();
    tracking = 1;
    $display("round %0d: flush started by cycle %0d with %0d cells of ep%0d queued and not started",
             round, declared, expected, LOST);

    // The walk, with the peers' traffic watched
    for (int e = 2; e < TB_NUM_EP; e++) begin
      last_move[e] = declared;
      moved[e] = cells_to(e);
      stalled[e] = 0;
    end
    start = tb_top.h.cycle;
    do begin
      tb_top.h.wait_cycles(POLL);
      expected += mark_flushed();
      read_flush(value);
      for (int e = 2; e < TB_NUM_EP; e++) begin
        if (cells_to(e) != moved[e]) begin
          moved[e] = cells_to(e);
          last_move[e] = tb_top.h.cycle;
        end else if (backlogged_to(e) && tb_top.h.cycle - last_move[e] > STALL_LIMIT && !stalled[e]) begin
          stalled[e] = 1;
          tb_top.h.sb.error($sformatf(
              "round %0d: no cell from ep%0d reached ep%0d for %0d cycles while packets waited for it",
              round, SOURCE, e, tb_top.h.cycle - last_move[e]));
        end
      end
      if (value - flush_start >= expected) feed_lost = 0;
    end while ((feed_lost || lost_packet_on_port() || value - flush_start < expected) &&
               tb_top.h.cycle - start < 30_000);
    tb_top.h.wait_cycles(SETTLE);
    expected += mark_flushed();
    read_flush(value);
    tracking = 0;
    report_rate(round, declared, tb_top.h.cycle);
    $display("round %0d: ING_FLUSH grew by %0d from cycle %0d to %0d, %0d cells of ep%0d packets were taken and not started",
             round, value - flush_start, declared, tb_top.h.cycle, expected, LOST);
    if (value - flush_start != expected)
      tb_top.h.sb.error($sformatf(
          "round %0d: ING_FLUSH grew by %0d while ep%0d was lost, but %0d cells of packets for it were queued or taken",
          round, value - flush_start, LOST, expected));
    if (expected < MIN_FLUSHED)
      tb_top.h.sb.error($sformatf("round %0d: only %0d cells to flush, fewer than the %0d the test needs",
                                  round, expected, MIN_FLUSHED));

    // Loss ends, and packets for the peer must arrive again once it is heard
    tb_top.h.release_ctrl(LOST, SOURCE);
    tb_top.h.wait_cycles(2 * REFRESH_MAX + SETTLE);
    feed_lost = 1;
  endtask

  initial if (tb_top.h.selected("top_flush_ctl_burst")) begin
    longint boundary;
    int rx_ctrl_offset;
    int total_expected;
    int flush_base;
    int flush_end;
    int round_expected;

    active = 1;
    total_expected = 0;
    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 400_000;
    tb_top.h.cfg.refresh = $urandom_range(REFRESH_MAX, REFRESH_MIN);
    void'($value$plusargs("stand_in_gap_min=%d", gap_min));
    void'($value$plusargs("stand_in_gap_max=%d", gap_max));
    tb_top.h.bring_up();
    tb_top.h.write_reg(SOURCE, RSF_REG_REFRESH, tb_top.h.cfg.refresh);
    for (int e = 1; e < TB_NUM_EP; e++)
    tb_top.h.write_reg(e, RSF_REG_REFRESH, $urandom_range(REFRESH_MAX, REFRESH_MIN));
    tb_top.h.write_reg(LOST, RSF_REG_DRAIN_RATE, FILL_DRAIN_RATE);
    $display("REFRESH %0d at ep%0d, %0d to %0d at its peers, stand-ins every %0d to %0d cycles",
             tb_top.h.cfg.refresh, SOURCE, REFRESH_MIN, REFRESH_MAX, gap_min, gap_max);

    // Sixteen endpoints at this one, twelve of them stand-ins
    tb_top.h.write_reg(SOURCE, RSF_REG_PEER_EN, 32'hFFFF);
    tb_top.h.commit_all(16'h1 << SOURCE, RSF_REG_EP_COUNT, EP_COUNT, RSF_REG_ACT_EP_COUNT, boundary);
    stand_ins_on = 1;
    feeding = 1;
    feed_lost = 1;
    for (int p = 0; p < TB_NUM_PLANES; p++) tb_top.h.plane[p].log_in[SOURCE] = 1;
    fork
      run_basic_stand_ins(gap_min, gap_max);
      watch_sent();
      feed();
    join_none

    // The lost peer's view of this endpoint and its own flows see losses that the model does not
    // predict, so those counters are only printed
    for (int r = RSF_DROP_CTL_STALE; r < RSF_NUM_DROPS; r++) tb_top.h.model.free_mask[LOST][r] = 1;
    tb_top.h.model.free_mask[SOURCE][RSF_DROP_ING_FLUSH] = 1;
    tb_top.h.wait_cycles(4 * REFRESH_MAX);
    read_flush(flush_base);

    // Cells that arrived before the stand-ins and the commit are left out of the count
    quiet_read(RSF_REG_RX_CTRL, rx_ctrl_offset);
    rx_ctrl_offset -= int'(ctrl_arrived);

    for (int round = 0; round < ROUNDS; round++) begin
      lose_peer(round, round_expected);
      total_expected += round_expected;
      tb_top.h.wait_cycles(4 * tb_top.h.cfg.refresh);
      check_rx_ctrl($sformatf("round %0d", round), rx_ctrl_offset);
    end

    // Everything not flushed is delivered
    feeding = 0;
    tb_top.h.write_reg(LOST, RSF_REG_DRAIN_RATE, RSF_DEF_DRAIN_RATE);
    tb_top.h.wait_quiescent(200_000, 2 * REFRESH_MAX + SETTLE);
    read_flush(flush_end);
    $display("ep%0d: ING_FLUSH grew by %0d over the run, %0d cells of %0d packets for ep%0d flushed by the count of what was queued",
             SOURCE, flush_end - flush_base, total_expected, flushed_packets, LOST);
    if (flush_end - flush_base != total_expected)
      tb_top.h.sb.error($sformatf("ep%0d: ING_FLUSH grew by %0d over the run, expected %0d", SOURCE,
                                  flush_end - flush_base, total_expected));
    check_rx_ctrl("end", rx_ctrl_offset);
    $display("%0d control cells from stand-ins 4 to %0d", stand_in_cells, EP_COUNT - 1);
    stand_ins_on = 0;
    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_flush_ctl_burst");
  end
endmodule
