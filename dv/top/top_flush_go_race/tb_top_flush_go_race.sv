// Goes toward a peer meet the start of its flush at an endpoint count change and at a disable

module tb_top_flush_go_race;
  import rsf_tb_pkg::*;

  localparam int SOURCE = 0;
  localparam int PEER = TB_NUM_EP - 1;
  localparam int LOW_COUNT = TB_NUM_EP - 1;
  localparam int COUNT_ROUNDS = 10;
  localparam int DISABLE_ROUNDS = 16;
  localparam int MIN_LEN = 64;
  localparam int MAX_LEN = 192;
  localparam int PORT_DEPTH = 4;
  localparam int REFRESH_MIN = 320;
  localparam int REFRESH_MAX = 400;
  localparam int AFTER_PACKETS = 2;

  // A round starts once this many packets to the peer have left since the last change
  localparam int RESUME_SOPS = 24;
  localparam int RESUME_LIMIT = 40_000;

  // The pulse pin rises at the boundary cycle that commit_all reports. The boundary itself comes
  // 8 or 9 cycles later and the active count changes in the cycle after it.
  localparam int COUNT_LAG = 10;

  // Packets whose last beat is this close to a count change may be refused or queued
  localparam int EDGE_MARGIN = 40;

  // A packet started before the flush began is on the planes well within this many cycles
  localparam int STARTED_BOUND = 300;

  // A round counts as a close meeting when a SOP cell to the peer left this near the change
  localparam int NEAR = 20;

  // Nothing leaves a disabled endpoint once the cell already chosen is out
  localparam int DISABLE_SLACK = 16;

  bit feeding;
  bit checking;
  bit holding;
  longint cut_after = -1;
  longint off_from = -1;
  longint off_until = -1;

  rsf_packet given[$];
  int sent_cells[longint];
  longint last_start[longint];
  longint peer_sops[$];

  // Credit cells and sync requests of the source to the peer, per class
  longint peer_cells[RSF_NUM_CLASSES][$];
  longint peer_syncs[RSF_NUM_CLASSES][$];

  // Packets a disable may have taken
  bit at_disable[longint];

  longint low_change[$];
  longint high_change[$];
  longint disable_at[$];
  longint enable_at[$];
  longint phase_b_start = -1;
  int flush_at_b;
  int dest_at_b;

  // Credit cells of the source, per flow
  int open_pkt[TB_NUM_FLOWS];
  int next_cell[TB_NUM_FLOWS];
  int next_seq[TB_NUM_FLOWS];
  int last_pkt[TB_NUM_FLOWS];
  longint open_start[TB_NUM_FLOWS];
  longint cells_checked;
  int framing_errors;

  function automatic longint packet_key(int flow, int pkt_no);
    return (longint'(flow) << 32) | longint'(pkt_no);
  endfunction

  // Two in three packets go to the peer, the rest to the other endpoints
  task automatic feed();
    while (feeding) begin
      while (tb_top.h.drv[SOURCE].queue.size() < PORT_DEPTH) begin
        int dst = $urandom_range(2) != 0 ? PEER : 1 + $urandom_range(PEER - 2);
        given.push_back(tb_top.h.drv[SOURCE].send(dst, $urandom_range(RSF_NUM_CLASSES - 1),
                                                  $urandom_range(MAX_LEN, MIN_LEN)));
      end
      tb_top.h.wait_cycles(4);
    end
  endtask

  // From the removal to the return plus EDGE_MARGIN, every packet to the peer that the port has
  // taken and that has not left whole may be flushed or refused. Packets taken later are not
  // marked, so the scoreboard fails on their loss. Those still queued at the next removal are
  // marked then.
  task automatic hold_removed();
    while (holding) begin
      for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
        int flow = rsf_flow(SOURCE, PEER, c);
        foreach (tb_top.h.model.pending[flow][i]) begin
          rsf_packet p = tb_top.h.model.pending[flow][i];
          longint key = packet_key(flow, p.pkt_no);
          if (p.accept_time == 0 || p.may_lose || p.must_lose) continue;
          if (sent_cells.exists(key) && sent_cells[key] >= p.num_cells()) continue;
          p.may_lose = 1;
          p.loss_reason = "queued or refused while the peer was beyond the endpoint count";
        end
      end
      tb_top.h.wait_cycles(1);
    end
  endtask

  function automatic void frame_error(string msg);
    framing_errors++;
    tb_top.h.sb.error(msg);
  endfunction

  // Every credit cell of the source belongs to a packet whose earlier cells left before it, from
  // its SOP cell on, in consecutive sequence numbers. A disable ends the packets in progress, so
  // the check starts afresh after it.
  task automatic check_cells();
    rsf_cell cells[$];
    longint starts[$];
    foreach (open_pkt[f]) begin
      open_pkt[f] = -1;
      last_pkt[f] = -1;
    end
    while (checking) begin
      tb_top.h.wait_cycles(1);
      tb_top.h.take_sent(SOURCE, cells, starts);
      foreach (cells[i]) begin
        rsf_hdr_t h = rsf_decode_hdr(cells[i].hdr);
        int src, dst, cls, pkt_no, len, cell_no;
        int flow;
        bit has_tag;
        if (h.kind == RSF_KIND_CTRL && h.dst == PEER)
          for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
            rsf_ctl_lane_t lane = rsf_decode_lane(cells[i].payload, c);
            if (lane.req_valid && lane.req_sync) peer_syncs[c].push_back(starts[i]);
          end
        if (h.kind != RSF_KIND_CREDIT) continue;
        cells_checked++;
        if (h.dst == PEER) peer_cells[h.cls].push_back(starts[i]);
        if (cut_after >= 0 && starts[i] > cut_after) begin
          foreach (open_pkt[f]) open_pkt[f] = -1;
          cut_after = -1;
        end
        if (off_from >= 0 && starts[i] > off_from && (off_until < 0 || starts[i] < off_until))
          frame_error($sformatf(
              "ep%0d to ep%0d c%0d: seq %0d started at cycle %0d while the endpoint was disabled",
              h.src, h.dst, h.cls, h.seq, starts[i]));
        flow = rsf_flow(h.src, h.dst, h.cls);
        has_tag = rsf_parse_tag(cells[i].payload, src, dst, cls, pkt_no, len, cell_no);

        // An EOP cell of fewer than 12 bytes holds only part of its signature
        if (!has_tag) begin
          pkt_no  = open_pkt[flow];
          cell_no = next_cell[flow];
        end

        if (open_pkt[flow] < 0 && (!h.sop || cell_no != 0 || !has_tag)) begin
          frame_error($sformatf(
              "ep%0d to ep%0d c%0d: seq %0d at cycle %0d (SOP %0d EOP %0d) left outside any packet, tag says cell %0d of packet %0d",
              h.src, h.dst, h.cls, h.seq, starts[i], h.sop, h.eop, has_tag ? cell_no : -1,
              has_tag ? pkt_no : -1));
          open_pkt[flow] = -1;
          continue;
        end
        if (open_pkt[flow] >= 0) begin
          if (h.sop || pkt_no != open_pkt[flow] || cell_no != next_cell[flow])
            frame_error($sformatf(
                "ep%0d to ep%0d c%0d: seq %0d at cycle %0d is cell %0d of packet %0d, expected cell %0d of packet %0d",
                h.src, h.dst, h.cls, h.seq, starts[i], cell_no, pkt_no, next_cell[flow], open_pkt[flow]));
          if (h.seq != next_seq[flow])
            frame_error($sformatf(
                "ep%0d to ep%0d c%0d: cell %0d of packet %0d at cycle %0d has seq %0d, expected %0d",
                h.src, h.dst, h.cls, cell_no, pkt_no, starts[i], h.seq, next_seq[flow]));
        end
        if (h.sop) begin
          if (pkt_no <= last_pkt[flow])
            frame_error($sformatf(
                "ep%0d to ep%0d c%0d: packet %0d started at cycle %0d after packet %0d", h.src,
                h.dst, h.cls, pkt_no, starts[i], last_pkt[flow]));
          last_pkt[flow] = pkt_no;
          open_start[flow] = starts[i];
          if (h.dst == PEER) peer_sops.push_back(starts[i]);
        end
        if (pkt_no >= 0) begin
          longint key = packet_key(flow, pkt_no);
          sent_cells[key] = sent_cells.exists(key) ? sent_cells[key] + 1 : 1;
          last_start[key] = starts[i];
        end
        open_pkt[flow]  = h.eop ? -1 : pkt_no;
        next_cell[flow] = cell_no + 1;
        next_seq[flow]  = (h.seq + 1) % TB_SEQ_MOD;
      end
    end
  endtask

  // commit_all waits for every child of its caller, so the traffic runs from here
  initial begin
    wait (feeding);
    fork
      feed();
      check_cells();
    join_none
  end

  function automatic int sops_since(longint from);
    int count = 0;
    foreach (peer_sops[i]) if (peer_sops[i] > from) count++;
    return count;
  endfunction

  // Distance from a change to the SOP cell to the peer that left nearest to it
  function automatic longint nearest_sop(longint at);
    longint best = -1;
    foreach (peer_sops[i]) begin
      longint distance = peer_sops[i] > at ? peer_sops[i] - at : at - peer_sops[i];
      if (best < 0 || distance < best) best = distance;
    end
    return best;
  endfunction

  task automatic wait_resumed(string what, longint from);
    longint start = tb_top.h.cycle;
    while (sops_since(from) < RESUME_SOPS && tb_top.h.cycle - start < RESUME_LIMIT)
      tb_top.h.wait_cycles(32);
    if (sops_since(from) < RESUME_SOPS)
      tb_top.h.sb.error($sformatf("%s: only %0d packets to ep%0d left in %0d cycles", what,
                                  sops_since(from), PEER, RESUME_LIMIT));
  endtask

  // The source's flows as after a reset, with its counters kept, as in the other disable tests
  function automatic void forget_source(bit mark);
    for (int peer = 0; peer < TB_NUM_EP; peer++) begin
      if (peer == SOURCE) continue;
      tb_top.h.model.ctl_seq_valid[SOURCE][peer] = 0;
      tb_top.h.model.ctl_log[SOURCE][peer].delete();
      for (int r = RSF_DROP_CTL_STALE; r < RSF_NUM_DROPS; r++) begin
        tb_top.h.model.free_mask[peer][r] = 1;
        tb_top.h.model.free_mask[SOURCE][r] = 1;
      end
      for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
        automatic int flow = rsf_flow(SOURCE, peer, c);
        automatic int unfinished = 0;

        // Packets still in the planes, the one in progress and the one charged behind it
        if (mark)
          foreach (tb_top.h.model.pending[flow][i]) begin
            rsf_packet p = tb_top.h.model.pending[flow][i];
            longint key = packet_key(flow, p.pkt_no);
            if (unfinished == 2) break;
            if (!sent_cells.exists(key) || sent_cells[key] < p.num_cells()) unfinished++;
            if (!p.must_lose) begin
              p.may_lose = 1;
              p.loss_reason = "in flight, started or charged at a disable";
              at_disable[key] = 1;
            end
          end
        tb_top.h.model.forget_flow(flow);
        tb_top.h.model.forget_flow(rsf_flow(peer, SOURCE, c));
      end
    end
  endfunction

  // EP_COUNT at the source alone. The model refuses the peer's control cells from the cycle the
  // active count changes, and forgets the limits it held for the peer's flows around the return.
  task automatic commit_count(int count, output longint boundary);
    while (tb_top.h.pulse.next_pulse - tb_top.h.cycle < 600) tb_top.h.wait_cycles(16);
    fork
      begin
        automatic longint pulses = tb_top.h.pulse.count;
        while (tb_top.h.pulse.count == pulses) tb_top.h.wait_cycles(1);
        tb_top.h.wait_cycles(COUNT_LAG);
        tb_top.h.model.src_refused[SOURCE][PEER] = count <= PEER;
        if (count > PEER)
          for (int c = 0; c < RSF_NUM_CLASSES; c++)
          tb_top.h.model.forget_flow(rsf_flow(SOURCE, PEER, c));
      end
    join_none

    // Own process for the commit, because its wait fork would also wait for the watcher above
    fork
      tb_top.h.commit_all(16'h1 << SOURCE, RSF_REG_EP_COUNT, count, RSF_REG_ACT_EP_COUNT, boundary);
    join
  endtask

  // Phase A, one round: the peer leaves the count at a boundary and comes back at the next one
  task automatic count_round(int round);
    longint boundary;
    longint low;
    longint high;
    int late_sops = 0;
    longint last_sop = -1;

    tb_top.h.wait_cycles($urandom_range(3_000));
    commit_count(LOW_COUNT, boundary);
    low = boundary + COUNT_LAG;
    holding = 1;
    fork
      hold_removed();
    join_none

    for (int c = 0; c < RSF_NUM_CLASSES; c++) tb_top.h.model.forget_flow(rsf_flow(SOURCE, PEER, c));
    commit_count(TB_NUM_EP, boundary);
    for (int c = 0; c < RSF_NUM_CLASSES; c++) tb_top.h.model.forget_flow(rsf_flow(SOURCE, PEER, c));
    high = boundary + COUNT_LAG;
    low_change.push_back(low);
    high_change.push_back(high);
    while (tb_top.h.cycle <= high + EDGE_MARGIN) tb_top.h.wait_cycles(1);
    holding = 0;

    // Only packets started before the change may leave for the peer while it is removed
    foreach (peer_sops[i])
    if (peer_sops[i] > low && peer_sops[i] < high) begin
      late_sops++;
      last_sop = peer_sops[i];
    end
    $display("count round %0d: ep%0d removed at cycle %0d and back at %0d, nearest SOP to it %0d cycles from the removal, %0d packets started after it%s",
             round, PEER, low, high, nearest_sop(low), late_sops,
             late_sops != 0 ? $sformatf(", the last at +%0d", last_sop - low) : "");
    if (late_sops > 2)
      tb_top.h.sb.error($sformatf(
          "count round %0d: %0d packets to removed ep%0d started after cycle %0d, at most the packet in progress and the charged one may",
          round, late_sops, PEER, low));
    if (last_sop > low + STARTED_BOUND)
      tb_top.h.sb.error($sformatf(
          "count round %0d: a packet to removed ep%0d started at cycle %0d, %0d cycles after the flush began",
          round, PEER, last_sop, last_sop - low));
    wait_resumed($sformatf("count round %0d", round), high);
  endtask

  // While the peer is out of the count, the source unsyncs its flows toward it. After the return,
  // the first credit cell of each class to the peer must therefore follow a control cell to the
  // peer with a sync request for that class, sent after the return. A round ends at the next
  // removal, and the last one at the first disable.
  function automatic void check_resync();
    foreach (high_change[r]) begin
      // The count may change one cycle before high
      longint from = high_change[r] - 1;
      longint to = r + 1 < low_change.size() ? low_change[r + 1] :
          disable_at.size() != 0 ? disable_at[0] : tb_top.h.cycle;
      string shown = "";
      for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
        longint first = -1;
        int syncs = 0;
        foreach (peer_cells[c][i])
        if (peer_cells[c][i] >= from && peer_cells[c][i] < to &&
            (first < 0 || peer_cells[c][i] < first))
          first = peer_cells[c][i];
        if (first < 0) begin
          shown = {shown, $sformatf(", c%0d none", c)};
          continue;
        end
        foreach (peer_syncs[c][i]) if (peer_syncs[c][i] >= from && peer_syncs[c][i] < first) syncs++;
        shown = {shown, $sformatf(", c%0d at +%0d after %0d sync requests", c, first - high_change[r], syncs)};
        if (syncs == 0)
          tb_top.h.sb.error($sformatf(
              "count round %0d: the first credit cell of flow %0d>%0d c%0d after the return left at cycle %0d, %0d cycles after it, and no control cell to ep%0d with a sync request for c%0d came before it",
              r, SOURCE, PEER, c, first, first - high_change[r], PEER, c));
      end
      $display("count round %0d: first credit cells to ep%0d after its return at %0d%s", r, PEER,
               high_change[r], shown);
    end
  endfunction

  // Phase B, one round: CTRL.ENABLE clears at a random cycle and is set again
  task automatic disable_round(int round);
    longint cleared;
    longint set_again;
    longint start;
    int off_cycles;
    bit [31:0] status;

    tb_top.h.wait_cycles($urandom_range(2_000));
    tb_top.h.write_reg_at(SOURCE, RSF_REG_CTRL, 1 << RSF_CTRL_FAIL_SILENT, cleared);
    off_from = cleared + DISABLE_SLACK;
    off_until = -1;
    cut_after = off_from;
    disable_at.push_back(cleared);

    // The last cells of the old life reach the plane logs before the packets are marked
    tb_top.h.wait_cycles(DISABLE_SLACK + RSF_CELL_BEATS + 2);
    forget_source(1);

    off_cycles = $urandom_range(1_500, 10);
    tb_top.h.wait_cycles(off_cycles);
    forget_source(0);
    off_until = tb_top.h.cycle;
    tb_top.h.write_reg_at(SOURCE, RSF_REG_CTRL, (1 << RSF_CTRL_ENABLE) | (1 << RSF_CTRL_FAIL_SILENT), set_again);
    enable_at.push_back(set_again);
    forget_source(0);
    $display("disable round %0d: ENABLE cleared at cycle %0d and set again at %0d", round, cleared,
             set_again);

    start = tb_top.h.cycle;
    do begin
      tb_top.h.wait_cycles(32);
      tb_top.h.read_reg(SOURCE, RSF_REG_STATUS, status);
    end while (status[RSF_STATUS_QUIET] && tb_top.h.cycle - start < 20_000);
    if (status[RSF_STATUS_QUIET])
      tb_top.h.sb.error($sformatf("disable round %0d: ep%0d still quiet 20,000 cycles after the enable",
                                  round, SOURCE));
    tb_top.h.wait_cycles(1_000);
    forget_source(0);
    wait_resumed($sformatf("disable round %0d", round), set_again);
  endtask

  // Subsets of the packets at a count edge that ING_DEST may have taken whole, as (packets, cells)
  function automatic bit edge_split(int cells[$], int dest_packets, int dest_cells);
    bit reach[longint];
    reach[0] = 1;
    foreach (cells[i]) begin
      longint keys[$];
      foreach (reach[k]) keys.push_back(k);
      foreach (keys[k]) reach[keys[k] + (longint'(1) << 32) + cells[i]] = 1;
    end
    return reach.exists((longint'(dest_packets) << 32) + dest_cells);
  endfunction

  // A later packet of the same flow, taken well before the cutoff, left. A packet still queued at
  // a removal is flushed with every packet behind it, so it cannot have been.
  function automatic bit passed_by(rsf_packet p, longint cutoff);
    foreach (given[i]) begin
      rsf_packet q = given[i];
      longint key = packet_key(rsf_flow(q.src, q.dst, q.cls), q.pkt_no);
      if (q.src != p.src || q.dst != p.dst || q.cls != p.cls || q.pkt_no <= p.pkt_no) continue;
      if (q.accept_time != 0 && q.accept_time < cutoff - EDGE_MARGIN && sent_cells.exists(key))
        return 1;
    end
    return 0;
  endfunction

  // Every packet the host gave is delivered whole, or its unsent cells are in ING_FLUSH, or it
  // reached the port while the peer was removed and counts once in ING_DEST
  task automatic account(int flush_base, int dest_base);
    int flush_now;
    int dest_now;
    int flush_expected = 0;
    int dest_sure = 0;
    int edge_cells[$];
    int edge_total = 0;
    int cut[DISABLE_ROUNDS];
    int dropped_whole[DISABLE_ROUNDS];
    int never_started = 0;
    int flush_b = 0;
    int flushed_packets = 0;
    int delivered = 0;
    int unsent[COUNT_ROUNDS + 1];
    string first_unsent[COUNT_ROUNDS + 1];
    int taken_after[COUNT_ROUNDS];
    int delivered_after[COUNT_ROUNDS];
    int flushed_after[COUNT_ROUNDS];
    int lost_after[COUNT_ROUNDS];
    string first_lost[COUNT_ROUNDS];

    foreach (cut[k]) begin
      cut[k] = 0;
      dropped_whole[k] = 0;
    end
    foreach (unsent[r]) unsent[r] = 0;
    foreach (taken_after[r]) begin
      taken_after[r] = 0;
      delivered_after[r] = 0;
      flushed_after[r] = 0;
      lost_after[r] = 0;
    end
    tb_top.h.read_drop(SOURCE, RSF_DROP_ING_FLUSH, flush_now);
    tb_top.h.read_drop(SOURCE, RSF_DROP_ING_DEST, dest_now);

    foreach (given[i]) begin
      rsf_packet p = given[i];
      longint key = packet_key(rsf_flow(p.src, p.dst, p.cls), p.pkt_no);
      int sent = sent_cells.exists(key) ? sent_cells[key] : 0;
      int cells = p.num_cells();
      int sure = 0;
      int near_edge = 0;
      int round = -1;
      int after = -1;

      if (p.accept_time == 0) begin
        tb_top.h.sb.error($sformatf("packet %0d of flow %0d>%0d c%0d was never taken", p.pkt_no,
                                    p.src, p.dst, p.cls));
        continue;
      end
      if (p.dst == PEER)
        foreach (low_change[r]) begin
          if (p.accept_time > low_change[r] + EDGE_MARGIN && p.accept_time < high_change[r] - EDGE_MARGIN)
            sure = 1;
          else if (p.accept_time >= low_change[r] - EDGE_MARGIN &&
                   p.accept_time <= high_change[r] + EDGE_MARGIN)
            near_edge = 1;
        end

      // Taken in the count phase after a return, clear of the edges
      if (p.dst == PEER && !sure && !near_edge && p.accept_time < phase_b_start) begin
        foreach (high_change[r]) if (p.accept_time > high_change[r] + EDGE_MARGIN) after = r;
        if (after >= 0) taken_after[after]++;
      end

      if (p.deliver_time != 0) begin
        delivered++;
        if (after >= 0) delivered_after[after]++;
        if (sure)
          tb_top.h.sb.error($sformatf(
              "packet %0d of flow %0d>%0d c%0d reached the port at cycle %0d while ep%0d was removed, and was delivered",
              p.pkt_no, p.src, p.dst, p.cls, p.accept_time, PEER));
        continue;
      end
      if (sure || (near_edge && sent == 0)) begin
        if (sent != 0)
          tb_top.h.sb.error($sformatf(
              "packet %0d of flow %0d>%0d c%0d reached the port while ep%0d was removed, and %0d of its cells were sent",
              p.pkt_no, p.src, p.dst, p.cls, PEER, sent));
        if (sure) dest_sure++;
        else begin
          if ($test$plusargs("show_edges"))
            $display("count edge: packet %0d of flow %0d>%0d c%0d, %0d cells, taken at cycle %0d", p.pkt_no,
                     p.src, p.dst, p.cls, cells, p.accept_time);
          edge_cells.push_back(cells);
          edge_total += cells;
        end
        continue;
      end

      // A packet taken after a return must arrive, unless it was still queued at the next removal
      // or a disable took it. Its unsent cells count in ING_FLUSH either way.
      if (after >= 0 && !at_disable.exists(key)) begin
        bit last_round = after + 1 == low_change.size();
        if (sent == 0) begin
          flush_expected += cells;
          flushed_packets++;
        end
        if (sent == 0 && !last_round && !passed_by(p, low_change[after + 1]))
          flushed_after[after]++;
        else begin
          string what = $sformatf("packet %0d of flow %0d>%0d c%0d taken at cycle %0d, %0d of %0d cells sent",
                                  p.pkt_no, p.src, p.dst, p.cls, p.accept_time, sent, cells);
          string why = "";
          if (sent == 0 && last_round) why = ", and no removal came after it";
          else if (sent == 0) why = ", though a later packet of its flow left before the next removal";
          if (lost_after[after] == 0) first_lost[after] = what;
          lost_after[after]++;
          tb_top.h.sb.error($sformatf("%s, after ep%0d came back in count round %0d, was never delivered%s",
                                      what, PEER, after, why));
        end
        continue;
      end

      // A packet queued in the count phase can still be cut by a disable
      if (phase_b_start < 0 ||
          (sent == 0 ? p.accept_time : last_start[key]) < phase_b_start) begin
        if (p.dst == PEER && sent == 0) begin
          if ($test$plusargs("show_edges"))
            $display("count flush: packet %0d of flow %0d>%0d c%0d, %0d cells, taken at cycle %0d", p.pkt_no,
                     p.src, p.dst, p.cls, cells, p.accept_time);
          flush_expected += cells;
          flushed_packets++;
        end else if (p.dst == PEER && sent < cells) begin
          tb_top.h.sb.error($sformatf(
              "packet %0d of flow %0d>%0d c%0d taken at cycle %0d left in part, %0d of %0d cells, the last at cycle %0d",
              p.pkt_no, p.src, p.dst, p.cls, p.accept_time, sent, cells, last_start[key]));
        end else if (p.dst == PEER) begin
          foreach (high_change[r]) if (p.accept_time > high_change[r]) round = r;
          round++;
          if (unsent[round] == 0)
            first_unsent[round] = $sformatf("packet %0d of flow %0d>%0d c%0d taken at cycle %0d, %0d of %0d cells sent",
                                            p.pkt_no, p.src, p.dst, p.cls, p.accept_time, sent, cells);
          unsent[round]++;
        end
        continue;
      end

      // A packet that left in part was cut by the disable after its last cell, and one that
      // never left by a disable after it reached the port
      foreach (disable_at[k])
      if (round < 0 && disable_at[k] >= (sent == 0 ? p.accept_time : last_start[key] - DISABLE_SLACK))
        round = k;
      if (round < 0) begin
        tb_top.h.sb.error($sformatf(
            "packet %0d of flow %0d>%0d c%0d taken at cycle %0d after the last disable was never delivered (%0d of %0d cells sent)",
            p.pkt_no, p.src, p.dst, p.cls, p.accept_time, sent, cells));
        continue;
      end
      flush_b += cells - sent;
      if (sent == 0) begin
        if ($test$plusargs("show_edges"))
          $display("disable round %0d: packet %0d of flow %0d>%0d c%0d, %0d cells, taken at cycle %0d, never left",
                   round, p.pkt_no, p.src, p.dst, p.cls, cells, p.accept_time);
        never_started++;
        flush_expected += cells;
        flushed_packets++;
      end else if (sent < cells) begin
        $display("disable round %0d: packet %0d of flow %0d>%0d c%0d left in part, %0d of %0d cells, the last at cycle %0d",
                 round, p.pkt_no, p.src, p.dst, p.cls, sent, cells, last_start[key]);
        cut[round]++;
        flush_expected += cells - sent;
        flushed_packets++;
      end else dropped_whole[round]++;
    end

    foreach (unsent[r])
    if (unsent[r] != 0)
      tb_top.h.sb.error($sformatf(
          "%0d packets to ep%0d taken %s left whole and were never delivered, the first is %s",
          unsent[r], PEER, r == 0 ? "before the first count change" :
          $sformatf("after its return in count round %0d", r - 1), first_unsent[r]));
    $display("%0d packets given, %0d delivered, %0d flushed in whole or in part, %0d refused as ING_DEST and %0d more at a count edge",
             given.size(), delivered, flushed_packets, dest_sure, edge_cells.size());
    foreach (taken_after[r]) begin
      string first = "";
      if (lost_after[r] != 0) first = {", the first is ", first_lost[r]};
      $display("count round %0d: %0d packets to ep%0d taken after its return, %0d delivered, %0d flushed at the next removal, %0d lost%s",
               r, taken_after[r], PEER, delivered_after[r], flushed_after[r], lost_after[r], first);
    end
    for (int k = 0; k < disable_at.size(); k++) begin
      $display("disable round %0d: nearest SOP to ep%0d %0d cycles from the disable, %0d packets cut after their first cell, %0d sent whole and lost at the peer",
               k, PEER, nearest_sop(disable_at[k]), cut[k], dropped_whole[k]);
      if (cut[k] > 1)
        tb_top.h.sb.error($sformatf(
            "disable round %0d: %0d packets were cut after their first cell, but only one packet is sent at a time",
            k, cut[k]));
    end
    $display("%0d packets flushed at a disable before their first cell", never_started);
    if (never_started > 2 * disable_at.size())
      tb_top.h.sb.error($sformatf(
          "%0d packets were flushed at %0d disables before their first cell, at most the packet in progress and the charged one may be at each",
          never_started, disable_at.size()));

    $display("ep%0d: over the disables ING_FLUSH grew by %0d and ING_DEST by %0d, and the packets the disables cut hold %0d unsent cells",
             SOURCE, flush_now - flush_at_b, dest_now - dest_at_b, flush_b);
    $display("ep%0d: ING_FLUSH grew by %0d (%0d, plus up to %0d at count edges), ING_DEST by %0d (%0d, plus up to %0d)",
             SOURCE, flush_now - flush_base, flush_expected, edge_total, dest_now - dest_base,
             dest_sure, edge_cells.size());
    if (edge_split(edge_cells, dest_now - dest_base - dest_sure,
                   edge_total - (flush_now - flush_base - flush_expected)))
      $display("ep%0d: the packets at the count edges explain both counters", SOURCE);
    else
      tb_top.h.sb.error($sformatf(
          "ep%0d: ING_FLUSH grew by %0d and ING_DEST by %0d, which no split of the packets at the count edges explains",
          SOURCE, flush_now - flush_base, dest_now - dest_base));
  endtask

  initial if (tb_top.h.selected("top_flush_go_race")) begin
    int flush_base;
    int dest_base;
    int close_count;
    int close_disable;
    int unsynced;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 800_000;
    tb_top.h.cfg.refresh = $urandom_range(REFRESH_MAX, REFRESH_MIN);
    tb_top.h.bring_up();
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.write_reg(e, RSF_REG_REFRESH, tb_top.h.cfg.refresh);
    $display("REFRESH %0d on every endpoint for the count changes", tb_top.h.cfg.refresh);

    // The peer's view of the source and the source's receive filter see drops the model does
    // not predict, and the flush and refusals are checked from the packets themselves
    for (int r = RSF_DROP_CTL_STALE; r < RSF_NUM_DROPS; r++) begin
      tb_top.h.model.free_mask[SOURCE][r] = 1;
      tb_top.h.model.free_mask[PEER][r] = 1;
    end
    tb_top.h.model.free_mask[SOURCE][RSF_DROP_ING_FLUSH] = 1;
    tb_top.h.model.free_mask[SOURCE][RSF_DROP_ING_DEST] = 1;
    tb_top.h.model.free_mask[SOURCE][RSF_DROP_RX_SRC_DISABLED] = 1;
    tb_top.h.read_drop(SOURCE, RSF_DROP_ING_FLUSH, flush_base);
    tb_top.h.read_drop(SOURCE, RSF_DROP_ING_DEST, dest_base);

    for (int p = 0; p < TB_NUM_PLANES; p++) tb_top.h.plane[p].log_in[SOURCE] = 1;
    checking = 1;
    feeding = 1;
    wait_resumed("start", 0);

    for (int round = 0; round < COUNT_ROUNDS; round++) count_round(round);

    // A long REFRESH keeps every peer from being counted lost while the source is disabled
    tb_top.h.cfg.refresh = RSF_DEF_REFRESH;
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.write_reg(e, RSF_REG_REFRESH, tb_top.h.cfg.refresh);
    phase_b_start = tb_top.h.cycle;
    tb_top.h.read_drop(SOURCE, RSF_DROP_ING_FLUSH, flush_at_b);
    tb_top.h.read_drop(SOURCE, RSF_DROP_ING_DEST, dest_at_b);
    for (int round = 0; round < DISABLE_ROUNDS; round++) disable_round(round);

    // Packets given to every flow after the last round must all arrive, and they push out every
    // older one
    feeding = 0;
    for (int n = 0; n < AFTER_PACKETS; n++)
    for (int dst = 1; dst < TB_NUM_EP; dst++)
    for (int c = 0; c < RSF_NUM_CLASSES; c++)
    given.push_back(tb_top.h.drv[SOURCE].send(dst, c, $urandom_range(MAX_LEN, MIN_LEN)));
    tb_top.h.wait_quiescent(200_000, 2 * tb_top.h.cfg.refresh + 512);
    tb_top.h.wait_cycles(64);
    checking = 0;

    close_count = 0;
    close_disable = 0;
    foreach (low_change[r]) if (nearest_sop(low_change[r]) <= NEAR) close_count++;
    foreach (disable_at[k]) if (nearest_sop(disable_at[k]) <= NEAR) close_disable++;
    $display("a SOP cell to ep%0d left within %0d cycles of the change in %0d of %0d count rounds and %0d of %0d disable rounds",
             PEER, NEAR, close_count, low_change.size(), close_disable, disable_at.size());
    if (close_count == 0)
      tb_top.h.sb.error($sformatf("no count round had a SOP cell to ep%0d within %0d cycles of the removal",
                                  PEER, NEAR));
    if (close_disable == 0)
      tb_top.h.sb.error($sformatf("no disable round had a SOP cell to ep%0d within %0d cycles of the disable",
                                  PEER, NEAR));

    // Every packet that left in part was cut by a disable or finished by now
    foreach (open_pkt[f])
    if (open_pkt[f] >= 0)
      frame_error($sformatf("flow %0d: packet %0d started at cycle %0d is still open, cell %0d never sent",
                            f, open_pkt[f], open_start[f], next_cell[f]));
    $display("%0d credit cells of ep%0d checked, %0d framing errors", cells_checked, SOURCE,
             framing_errors);
    if (cells_checked == 0) tb_top.h.sb.error($sformatf("no credit cell of ep%0d was seen", SOURCE));

    check_resync();
    account(flush_base, dest_base);
    tb_top.h.read_drop(PEER, RSF_DROP_ROB_UNSYNCED, unsynced);
    $display("ep%0d: ROB_UNSYNCED %0d", PEER, unsynced);
    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_flush_go_race");
  end
endmodule
