// Control cells from fifteen peers fill all four receive links of one endpoint

module tb_top_ctl_flood;
  import rsf_tb_pkg::*;

  `include "top_stand_ins.svh"

  localparam int LOST = 1;
  localparam int LOW_COUNT = 8;
  localparam int PORT_DEPTH = 6;
  localparam int POLL = 16;
  localparam int FLOOD_CYCLES = 6000;
  localparam int FLUSH_HOLD = 3000;

  // Every real endpoint keeps REFRESH at 320 or more, so that no peer counts another lost while
  // its control cells wait behind data
  localparam int REFRESH_MIN = 320;
  localparam int REFRESH_MAX = 400;

  // Each stand-in sends at the legal minimum spacing toward SOURCE, on plane peer % 4. Three
  // stand-ins per plane offer more than a link carries, so a cell is held back while two cells
  // already wait for the link. That keeps every link busy without a deep queue in the plane.
  localparam int GAP_MIN = 32;
  localparam int GAP_MAX = 40;
  localparam int LINK_QUEUE = 2;

  // The slow grants of the lost peer keep packets queued for it, so its flush has work
  localparam int LOST_DRAIN_RATE = 32;

  // Four receive links carry at most four cells per 18 cycles, and we need most of that
  localparam real MIN_CELLS_PER_SLOT = 3.0;

  bit active;
  bit feeding;
  int host_limit = EP_COUNT;
  int active_count = TB_NUM_EP;

  // Stand-ins whose filter verdict changes at a commit stay quiet from guard_from to guard_until
  longint guard_from = -1;
  longint guard_until = -1;
  int guard_low;
  int guard_high;

  // Send times, sequence numbers and mask epoch echoes of the stand-ins
  longint last_sent[RSF_NUM_EP];
  longint closest_gap = -1;
  int own_next[RSF_NUM_EP][RSF_NUM_CLASSES];
  int echo_epoch[RSF_NUM_EP];

  // Packets of SOURCE that may be flushed, and what left the endpoint
  rsf_packet candidates[$];
  bit started[longint];
  longint cells_sent[RSF_NUM_EP][RSF_NUM_CLASSES];
  longint last_ctrl_to[TB_NUM_EP];
  longint widest_ctrl_gap[TB_NUM_EP];
  longint widest_ctrl_end[TB_NUM_EP];

  // Control cells at the receive pins of SOURCE
  bit rx_close[TB_NUM_PLANES];
  longint ctrl_passed;
  longint ctrl_refused;
  bit measuring;
  longint measured_cells;
  longint measured_cycles;

  always @(posedge tb_top.h.clk)
    if (active) begin
      if (measuring) measured_cycles++;
      for (int p = 0; p < TB_NUM_PLANES; p++) begin
        automatic int beat = rx_word(p);
        if (beat == RSF_HDR_BEATS + (RSF_CTL_CLOSE / 32))
          rx_close[p] = tb_top.h.pl_rx_data[SOURCE][RSF_LINK_W*p+(RSF_CTL_CLOSE%32)];
        if (beat == RSF_CELL_BEATS - 1) begin
          automatic rsf_hdr_t h = rsf_decode_hdr(rx_hdr[p]);
          if (h.kind == RSF_KIND_CTRL && h.dst == SOURCE && !rx_close[p]) begin
            if (measuring) measured_cells++;
            if (h.src < active_count) ctrl_passed++;
            else ctrl_refused++;
          end
        end
      end
    end

  function automatic bit [RSF_CELL_BITS-1:0] stand_in_payload(int peer);
    bit [RSF_CELL_BITS-1:0] payload = '0;
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      int base = RSF_CTL_LANE_W * c;
      int backlog = (ctl_seq[peer] + c) % 4;
      payload[base+RSF_CTL_REQ_VALID] = 1'b1;
      payload[base+RSF_CTL_REQ_SYNC] = !own_synced[peer][c];
      payload[base+RSF_CTL_REQ_EPOCH_LO+:RSF_EPOCH_W] = RSF_EPOCH_W'(own_epoch[peer][c]);
      payload[base+RSF_CTL_REQ_BACKLOG_LO+:RSF_BACKLOG_W] = RSF_BACKLOG_W'(backlog);
      payload[base+RSF_CTL_REQ_NEXT_LO+:RSF_SEQ_W] = RSF_SEQ_W'(own_next[peer][c]);
      payload[base+RSF_CTL_REQ_END_LO+:RSF_SEQ_W] = RSF_SEQ_W'(own_next[peer][c] + backlog);
      if (request_seen[peer][c]) begin
        payload[base+RSF_CTL_GNT_VALID] = 1'b1;
        payload[base+RSF_CTL_GNT_EPOCH_LO+:RSF_EPOCH_W] = RSF_EPOCH_W'(request_epoch[peer][c]);
        payload[base+RSF_CTL_GNT_LIMIT_LO+:RSF_SEQ_W] =
            RSF_SEQ_W'(request_next[peer][c] + RSF_WINDOW);
      end
    end
    payload[RSF_CTL_RXMASK_LO+:RSF_NUM_PLANES] = '1;
    payload[RSF_CTL_TXMASK_LO+:RSF_NUM_PLANES] = '1;
    payload[RSF_CTL_UPMASK_LO+:RSF_NUM_PLANES] = '1;
    payload[RSF_CTL_ECHO_EPOCH_LO+:3] = 3'(echo_epoch[peer]);
    payload[RSF_CTL_CRC_HI:RSF_CTL_CRC_LO] = rsf_crc16(payload);
    return payload;
  endfunction

  // Cells toward SOURCE that are ready for the link of plane p
  function automatic int link_backlog(int p);
    int count = 0;
    foreach (tb_top.h.plane[p].out_queue[SOURCE][i])
    if (tb_top.h.plane[p].out_queue[SOURCE][i].ready <= tb_top.h.cycle) count++;
    return count;
  endfunction

  function automatic bit guarded(int peer);
    return peer >= guard_low && peer < guard_high && tb_top.h.cycle >= guard_from &&
        tb_top.h.cycle <= guard_until;
  endfunction

  task automatic run_stand_ins();
    for (int peer = FIRST_STAND_IN; peer < EP_COUNT; peer++) begin
      ctl_seq[peer] = $urandom_range(TB_SEQ_MOD - 1);
      next_due[peer] = tb_top.h.cycle + $urandom_range(GAP_MAX);
      last_sent[peer] = -1;
      echo_epoch[peer] = 0;
      for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
        own_epoch[peer][c] = $urandom_range(7);
        own_next[peer][c]  = $urandom_range(TB_SEQ_MOD - 1);
      end
    end
    while (stand_ins_on) begin
      tb_top.h.wait_cycles(1);
      if (stand_ins_paused) continue;
      for (int peer = FIRST_STAND_IN; peer < EP_COUNT; peer++) begin
        int p = peer % TB_NUM_PLANES;
        if (tb_top.h.cycle < next_due[peer] || guarded(peer) || link_backlog(p) >= LINK_QUEUE)
          continue;
        tb_top.h.plane[p].inject(SOURCE, stand_in_cell(peer, stand_in_payload(peer)), tb_top.h.cycle);
        stand_in_cells++;
        if (last_sent[peer] >= 0 && (closest_gap < 0 || tb_top.h.cycle - last_sent[peer] < closest_gap))
          closest_gap = tb_top.h.cycle - last_sent[peer];
        last_sent[peer] = tb_top.h.cycle;
        next_due[peer]  = tb_top.h.cycle + $urandom_range(GAP_MAX, GAP_MIN);
      end
    end
  endtask

  // A stand-in grants the whole window beyond the reported next_seq and echoes our mask epoch
  function automatic void note_control(int peer, bit [RSF_CELL_BITS-1:0] payload);
    if (payload[RSF_CTL_CLOSE]) return;
    echo_epoch[peer] = payload[RSF_CTL_MASK_EPOCH_LO+:3];
    follow_lanes(peer, payload);
  endfunction

  function automatic longint packet_key(int dst, int cls, int pkt_no);
    return (longint'(rsf_flow(SOURCE, dst, cls)) << 32) | longint'(pkt_no);
  endfunction

  task automatic watch_sent();
    rsf_cell cells[$];
    longint starts[$];
    forever begin
      tb_top.h.wait_cycles(1);
      tb_top.h.take_sent(SOURCE, cells, starts);
      foreach (cells[i]) begin
        rsf_hdr_t h = rsf_decode_hdr(cells[i].hdr);
        if (h.kind == RSF_KIND_CTRL && h.dst >= FIRST_STAND_IN) note_control(h.dst, cells[i].payload);
        if (h.kind == RSF_KIND_CTRL && h.dst < TB_NUM_EP && !cells[i].payload[RSF_CTL_CLOSE]) begin
          if (last_ctrl_to[h.dst] > 0 && starts[i] - last_ctrl_to[h.dst] > widest_ctrl_gap[h.dst]) begin
            widest_ctrl_gap[h.dst] = starts[i] - last_ctrl_to[h.dst];
            widest_ctrl_end[h.dst] = starts[i];
          end
          last_ctrl_to[h.dst] = starts[i];
        end
        if (h.kind != RSF_KIND_CREDIT) continue;
        cells_sent[h.dst][h.cls]++;
        if (h.sop) begin
          int src, dst, cls, pkt_no, len, cell_no;
          if (rsf_parse_tag(cells[i].payload, src, dst, cls, pkt_no, len, cell_no))
            started[packet_key(h.dst, h.cls, pkt_no)] = 1;
        end
      end
    end
  endtask

  // Many single-cell packets, the rest up to 2,048 bytes, to every peer the host may address
  task automatic feed();
    while (feeding) begin
      while (tb_top.h.drv[SOURCE].queue.size() < PORT_DEPTH) begin
        int dst;
        int len;
        rsf_packet p;
        if ($urandom_range(3) == 0) dst = LOST;
        else dst = $urandom_range(host_limit - 1, 2);
        len = $urandom_range(4) < 2 ? $urandom_range(RSF_CELL_BYTES, RSF_MIN_PKT_BYTES) :
            $urandom_range(RSF_MAX_PKT_BYTES, RSF_MIN_PKT_BYTES);
        p = tb_top.h.drv[SOURCE].send(dst, $urandom_range(RSF_NUM_CLASSES - 1), len);
        if (dst == LOST || dst >= FIRST_STAND_IN) begin
          p.may_lose = 1;
          p.loss_reason = "may be flushed";
          candidates.push_back(p);
        end
      end
      tb_top.h.wait_cycles(POLL);
    end
  endtask

  function automatic bit host_holds(int from);
    rsf_host_driver drv = tb_top.h.drv[SOURCE];
    if (drv.current != null && drv.current.dst >= from) return 1;
    foreach (drv.queue[i]) if (drv.queue[i].dst >= from) return 1;
    return 0;
  endfunction

  task automatic check_rx_ctrl(string when, int offset);
    int value;
    quiet_read(RSF_REG_RX_CTRL, value);
    $display("%s at cycle %0d: RX_CTRL %0d, %0d control cells passed the filter, %0d refused",
             when, tb_top.h.cycle, value - offset, ctrl_passed, ctrl_refused);
    if (value - offset != ctrl_passed)
      tb_top.h.sb.error($sformatf(
          "%s: RX_CTRL counts %0d control cells, but %0d passed the receive filter", when,
          value - offset, ctrl_passed));
  endtask

  task automatic flood(int cycles);
    measuring = 1;
    tb_top.h.wait_cycles(cycles);
    measuring = 0;
  endtask

  // The stand-ins whose verdict changes are quiet around the boundary, so that each of their
  // cells is judged under a known endpoint count
  task automatic change_count(int count);
    longint boundary;
    longint target;
    while (tb_top.h.pulse.next_pulse - tb_top.h.cycle < 600) tb_top.h.wait_cycles(16);
    target = tb_top.h.pulse.next_pulse;
    guard_low = count < active_count ? count : active_count;
    guard_high = count < active_count ? active_count : count;
    guard_from = target - 400;
    guard_until = target + 200;
    measuring = 1;
    tb_top.h.commit_all(16'h1 << SOURCE, RSF_REG_EP_COUNT, count, RSF_REG_ACT_EP_COUNT, boundary);
    measuring = 0;
    active_count = count;
    while (tb_top.h.cycle <= guard_until) tb_top.h.wait_cycles(1);
  endtask

  task automatic lose_peer();
    int flush_start;
    int value;
    longint start;
    read_flush(flush_start);
    tb_top.h.hold_ctrl(LOST, SOURCE);
    $display("ep%0d silent toward ep%0d from cycle %0d", LOST, SOURCE, tb_top.h.cycle);
    start = tb_top.h.cycle;
    measuring = 1;
    do begin
      tb_top.h.wait_cycles(POLL);
      read_flush(value);
    end while (value == flush_start && tb_top.h.cycle - start < 8 * REFRESH_MAX);
    if (value == flush_start)
      tb_top.h.sb.error($sformatf("ING_FLUSH did not move in %0d cycles of silence", 8 * REFRESH_MAX));
    else $display("flush of ep%0d started by cycle %0d", LOST, tb_top.h.cycle);
    tb_top.h.wait_cycles(FLUSH_HOLD);
    measuring = 0;
    read_flush(value);
    $display("ING_FLUSH grew by %0d while ep%0d was silent", value - flush_start, LOST);
    tb_top.h.release_ctrl(LOST, SOURCE);
  endtask

  // A packet that never left is flushed whole. One that started leaves whole, and a packet for
  // the real peer arrives.
  task automatic check_flush(int flush_base);
    int flush_end;
    int expected = 0;
    int flushed = 0;
    longint started_cells[RSF_NUM_EP][RSF_NUM_CLASSES];
    read_flush(flush_end);
    foreach (candidates[i]) begin
      rsf_packet p = candidates[i];
      if (p.accept_time == 0) begin
        tb_top.h.sb.error($sformatf("packet %0d of flow %0d>%0d c%0d was never taken", p.pkt_no,
                                    SOURCE, p.dst, p.cls));
        continue;
      end
      if (!started.exists(packet_key(p.dst, p.cls, p.pkt_no))) begin
        expected += p.num_cells();
        flushed++;
        continue;
      end
      started_cells[p.dst][p.cls] += p.num_cells();
      if (p.dst == LOST && p.deliver_time == 0)
        tb_top.h.sb.error($sformatf("packet %0d of flow %0d>%0d c%0d started and never arrived",
                                    p.pkt_no, SOURCE, p.dst, p.cls));
    end
    for (int d = FIRST_STAND_IN; d < EP_COUNT; d++)
    for (int c = 0; c < RSF_NUM_CLASSES; c++)
    if (cells_sent[d][c] != started_cells[d][c])
      tb_top.h.sb.error($sformatf(
          "flow %0d>%0d c%0d sent %0d cells, but the packets it started hold %0d", SOURCE, d, c,
          cells_sent[d][c], started_cells[d][c]));
    $display("ING_FLUSH grew by %0d, %0d packets of %0d that may be flushed never left, %0d cells",
             flush_end - flush_base, flushed, candidates.size(), expected);
    if (flush_end - flush_base != expected)
      tb_top.h.sb.error($sformatf("ING_FLUSH grew by %0d, expected %0d", flush_end - flush_base,
                                  expected));
  endtask

  // Everything for the stand-ins and the lost peer has either left or been flushed once the
  // endpoint sends no credit cell for a while
  task automatic wait_sent_out(longint limit);
    longint total;
    longint previous = -1;
    longint start = tb_top.h.cycle;
    longint still = tb_top.h.cycle;
    forever begin
      tb_top.h.wait_cycles(64);
      total = 0;
      foreach (cells_sent[d, c]) total += cells_sent[d][c];
      if (total != previous) begin
        previous = total;
        still  = tb_top.h.cycle;
      end
      if (tb_top.h.drv[SOURCE].idle() && tb_top.h.cycle - still >= 2048) return;
      if (tb_top.h.cycle - start > limit) begin
        tb_top.h.sb.error($sformatf("ep%0d still sends credit cells after %0d cycles", SOURCE, limit));
        return;
      end
    end
  endtask

  // The traffic runs in a process of its own, because commit_all waits for the children of the
  // process that calls it
  initial begin
    wait (stand_ins_on);
    fork
      watch_sent();
      run_stand_ins();
      feed();
    join_none
  end

  initial if (tb_top.h.selected("top_ctl_flood")) begin
    longint boundary;
    int rx_ctrl_offset;
    int flush_base;
    int disabled_base;
    int disabled_end;

    active = 1;
    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 300_000;
    tb_top.h.cfg.refresh = $urandom_range(REFRESH_MAX, REFRESH_MIN);
    tb_top.h.bring_up();
    tb_top.h.write_reg(SOURCE, RSF_REG_REFRESH, tb_top.h.cfg.refresh);
    for (int e = 1; e < TB_NUM_EP; e++)
    tb_top.h.write_reg(e, RSF_REG_REFRESH, $urandom_range(REFRESH_MAX, REFRESH_MIN));
    tb_top.h.write_reg(LOST, RSF_REG_DRAIN_RATE, LOST_DRAIN_RATE);
    $display("REFRESH %0d at ep%0d, stand-ins every %0d to %0d cycles", tb_top.h.cfg.refresh,
             SOURCE, GAP_MIN, GAP_MAX);

    // Sixteen endpoints at SOURCE, twelve of them stand-ins
    for (int p = 0; p < TB_NUM_PLANES; p++) tb_top.h.plane[p].log_in[SOURCE] = 1;
    tb_top.h.write_reg(SOURCE, RSF_REG_PEER_EN, 32'hFFFF);
    tb_top.h.commit_all(16'h1 << SOURCE, RSF_REG_EP_COUNT, EP_COUNT, RSF_REG_ACT_EP_COUNT, boundary);
    active_count = EP_COUNT;
    read_flush(flush_base);
    read_counter(RSF_REG_DROP_BASE + 16'(4 * RSF_DROP_RX_SRC_DISABLED), disabled_base);
    stand_ins_on = 1;
    feeding = 1;

    // The lost peer's view of SOURCE sees losses the model does not predict, and SOURCE's flush is
    // checked from the packets that never left
    for (int r = RSF_DROP_CTL_STALE; r < RSF_NUM_DROPS; r++) tb_top.h.model.free_mask[LOST][r] = 1;
    tb_top.h.model.free_mask[SOURCE][RSF_DROP_ING_FLUSH] = 1;
    tb_top.h.wait_cycles(4 * REFRESH_MAX);
    quiet_read(RSF_REG_RX_CTRL, rx_ctrl_offset);
    rx_ctrl_offset -= int'(ctrl_passed);

    // Flood alone
    flood(FLOOD_CYCLES);
    check_rx_ctrl("flood", rx_ctrl_offset);

    // Flood while the lost peer's queues are flushed
    lose_peer();
    flood(FLOOD_CYCLES);
    check_rx_ctrl("loss", rx_ctrl_offset);

    // Flood with the endpoint count lowered and raised again
    host_limit = LOW_COUNT;
    while (host_holds(LOW_COUNT)) tb_top.h.wait_cycles(POLL);
    change_count(LOW_COUNT);
    flood(FLOOD_CYCLES);
    change_count(EP_COUNT);
    host_limit = EP_COUNT;
    flood(FLOOD_CYCLES);
    check_rx_ctrl("count", rx_ctrl_offset);

    $display("control cells at the receive pins: %0d in %0d cycles of flood, %0.2f per 18 cycles",
             measured_cells, measured_cycles, 18.0 * real'(measured_cells) / real'(measured_cycles));
    $display("%0d control cells from stand-ins %0d to %0d, one stand-in's closest pair %0d cycles apart",
             stand_in_cells, FIRST_STAND_IN, EP_COUNT - 1, closest_gap);
    if (18.0 * real'(measured_cells) / real'(measured_cycles) < MIN_CELLS_PER_SLOT)
      tb_top.h.sb.error($sformatf("only %0d control cells in %0d cycles, the flood is too thin",
                                  measured_cells, measured_cycles));

    for (int e = 1; e < TB_NUM_EP; e++)
    $display("widest gap between control cells from ep%0d to ep%0d: %0d cycles, ending at cycle %0d",
             SOURCE, e, widest_ctrl_gap[e], widest_ctrl_end[e]);

    // Drain, with the stand-ins still granting
    feeding = 0;
    tb_top.h.write_reg(LOST, RSF_REG_DRAIN_RATE, RSF_DEF_DRAIN_RATE);
    tb_top.h.wait_quiescent(200_000, 2 * REFRESH_MAX + SETTLE);
    wait_sent_out(40_000);
    check_flush(flush_base);
    check_rx_ctrl("end", rx_ctrl_offset);

    // Cells from stand-ins beyond a lowered count are refused by the filter
    quiet_read(RSF_REG_DROP_BASE + 16'(4 * RSF_DROP_RX_SRC_DISABLED), disabled_end);
    $display("RX_SRC_DISABLED grew by %0d, %0d control cells came from beyond the count",
             disabled_end - disabled_base, ctrl_refused);
    tb_top.h.model.exp_drop[SOURCE][RSF_DROP_RX_SRC_DISABLED] += int'(ctrl_refused);
    stand_ins_on = 0;
    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_ctl_flood");
  end
endmodule
