// A destination stops serving its source until the source counts it lost, then serves it again

module tb_top_peer_en_far;
  import rsf_tb_pkg::*;

  localparam int ROUNDS = 8;
  localparam int REFRESH_MIN = 320;
  localparam int REFRESH_MAX = 2048;
  localparam int MIN_LEN = 64;
  localparam int MAX_LEN = 512;
  localparam int PORT_DEPTH = 2;
  localparam int FEED_GAP = 96;
  localparam int TICK_OFFSET = 63;
  localparam int LOSS_TICKS = 6;
  localparam bit [31:0] ALL_PEERS = (1 << TB_NUM_EP) - 1;

  // A live peer refreshes only once per its own REFRESH, so every endpoint must hear from each
  // peer well inside five of its own ticks. The guard covers plane latency and cell spacing.
  localparam int REFRESH_GUARD = 300;

  // Packet fates and counter edges within this many cycles of a register write, a count change,
  // or the start or end of a loss may go either way
  localparam int EDGE = 64;

  // A loss starts at a tick, which we place only between five and six ticks after the last
  // control cell, and it is taken a few cycles after the cell that ends it
  localparam int LOSS_SLACK = 64;

  // The pulse pin rises at the boundary cycle commit_all reports, and the active count changes
  // about ten cycles later
  localparam int COUNT_LAG = 10;

  // The packet in progress and the charged one are on the planes well within this
  localparam int STARTED_BOUND = 1_000;
  localparam int RESUME_LIMIT = 40_000;

  // A packet whose last cell left or arrived this soon before a round began can still meet its
  // refusals
  localparam int FLIGHT = 600;

  // A cell that starts this soon after a register write may have been chosen before it
  localparam int SEND_SLACK = 16;

  // A queued packet is only taken as flushed by a loss or removal that starts this soon after it
  localparam int FLUSH_REACH = 60_000;

  // Rounds
  int round_src[$];
  int round_dst[$];
  int round_case[$];
  int round_refresh[$];
  longint round_log[$];
  longint round_start[$];
  longint round_end[$];
  longint round_back[$];

  // Stretches in which off_ep does not serve off_peer, by PEER_EN or by its endpoint count
  int off_ep[$];
  int off_peer[$];
  int off_round[$];
  bit off_removed[$];
  longint off_from[$];
  longint off_to[$];

  // Stretches in which loss_ep may count loss_peer lost, found from the control cells it received
  int loss_ep[$];
  int loss_peer[$];
  int loss_round[$];
  longint loss_start_early[$];
  longint loss_start_late[$];
  longint loss_end_early[$];
  longint loss_end_late[$];

  // Data and control cells between the pair of the running round, at the receive pins
  int arrival_ep[$];
  int arrival_src[$];
  int arrival_round[$];
  bit arrival_ctrl[$];
  longint arrival_at[$];

  // Credit cells at the plane inputs
  int sent_cells[longint];
  longint first_start[longint];
  longint last_start[longint];
  int tag_pkt[TB_NUM_FLOWS];
  longint seq_pkt[longint];
  longint arrived_first[longint];
  longint arrived_last[longint];
  longint sops[TB_NUM_EP][TB_NUM_EP][$];

  bit feeding;
  bit collecting;
  bit marking;
  bit logging;
  bit monitoring;
  int cur_round = -1;
  int cur_src = -1;
  int cur_dst = -1;
  rsf_packet given[$];

  int rx_beat[TB_NUM_EP][TB_NUM_PLANES];
  bit [31:0] rx_high[TB_NUM_EP][TB_NUM_PLANES];

  function automatic longint packet_key(int flow, int pkt_no);
    return (longint'(flow) << 32) | longint'(pkt_no);
  endfunction

  function automatic bit in_pair(int src, int dst, int a, int b);
    return (src == a && dst == b) || (src == b && dst == a);
  endfunction

  // Fates between the pair are judged at the end, from the stretches the round made
  function automatic void loosen(rsf_packet p);
    if (p.must_lose) return;
    p.may_lose = 1;
    p.loss_reason = "between endpoints that stopped serving each other, judged at the end";
  endfunction

  // Traffic from every endpoint, two in three of the source's packets for the destination and
  // half of the destination's for the source
  task automatic feed();
    while (feeding) begin
      for (int e = 0; e < TB_NUM_EP; e++)
      while (tb_top.h.drv[e].queue.size() < PORT_DEPTH) begin
        int dst;
        rsf_packet p;
        if (e == cur_src && $urandom_range(2) != 0) dst = cur_dst;
        else if (e == cur_dst && $urandom_range(1) != 0) dst = cur_src;
        else
          do dst = $urandom_range(TB_NUM_EP - 1); while (dst == e);
        p = tb_top.h.drv[e].send(dst, $urandom_range(RSF_NUM_CLASSES - 1),
                                 $urandom_range(MAX_LEN, MIN_LEN));
        if (marking && in_pair(p.src, p.dst, cur_src, cur_dst)) loosen(p);
        given.push_back(p);
      end
      tb_top.h.wait_cycles(FEED_GAP);
    end
  endtask

  // Credit cells per packet, from the plane inputs
  task automatic collect();
    rsf_cell cells[$];
    longint starts[$];
    foreach (tag_pkt[f]) tag_pkt[f] = -1;
    while (collecting) begin
      tb_top.h.wait_cycles(1);
      for (int e = 0; e < TB_NUM_EP; e++) begin
        tb_top.h.take_sent(e, cells, starts);
        foreach (cells[i]) begin
          rsf_hdr_t h = rsf_decode_hdr(cells[i].hdr);
          int src, dst, cls, pkt_no, len, cell_no, flow;
          longint key;
          if (h.kind != RSF_KIND_CREDIT) continue;
          flow = rsf_flow(h.src, h.dst, h.cls);

          // An EOP cell of fewer than 12 bytes holds only part of its signature
          if (rsf_parse_tag(cells[i].payload, src, dst, cls, pkt_no, len, cell_no))
            tag_pkt[flow] = pkt_no;
          else pkt_no = tag_pkt[flow];
          if (pkt_no < 0) continue;

          key = packet_key(flow, pkt_no);
          if (!sent_cells.exists(key)) begin
            sent_cells[key]  = 0;
            first_start[key] = starts[i];
          end
          sent_cells[key]++;
          last_start[key] = starts[i];
          seq_pkt[(longint'(flow) << RSF_SEQ_W) | h.seq] = key;
          if (h.sop && h.src < TB_NUM_EP && h.dst < TB_NUM_EP)
            sops[h.src][h.dst].push_back(starts[i]);
        end
      end
    end
  endtask

  // Receive pins, beat 1 of every cell completes the header. A credit cell is matched to its
  // packet by flow and sequence number.
  function automatic void note_arrival(int ep, bit [63:0] hdr);
    rsf_hdr_t h = rsf_decode_hdr(hdr);
    longint at = tb_top.h.cycle + RSF_CELL_BEATS - 2;
    longint cell_id;
    if (!logging || !in_pair(ep, h.src, cur_src, cur_dst) || ep == h.src) return;
    if (h.kind != RSF_KIND_CTRL && h.kind != RSF_KIND_CREDIT) return;
    arrival_ep.push_back(ep);
    arrival_src.push_back(h.src);
    arrival_round.push_back(cur_round);
    arrival_ctrl.push_back(h.kind == RSF_KIND_CTRL);
    arrival_at.push_back(at);
    if (h.kind != RSF_KIND_CREDIT) return;
    cell_id = (longint'(rsf_flow(h.src, h.dst, h.cls)) << RSF_SEQ_W) | h.seq;
    if (!seq_pkt.exists(cell_id)) return;
    if (!arrived_first.exists(seq_pkt[cell_id])) arrived_first[seq_pkt[cell_id]] = at;
    arrived_last[seq_pkt[cell_id]] = at;
  endfunction

  always @(posedge tb_top.h.clk)
    if (monitoring)
      for (int e = 0; e < TB_NUM_EP; e++)
      for (int p = 0; p < TB_NUM_PLANES; p++)
      if (tb_top.h.pl_rx_valid[e][p] === 1'b1) begin
        if (rx_beat[e][p] == 0) rx_high[e][p] = tb_top.h.pl_rx_data[e][RSF_LINK_W*p+:RSF_LINK_W];
        else if (rx_beat[e][p] == 1)
          note_arrival(e, {rx_high[e][p], tb_top.h.pl_rx_data[e][RSF_LINK_W*p+:RSF_LINK_W]});
        rx_beat[e][p] = (rx_beat[e][p] + 1) % RSF_CELL_BEATS;
      end

  // commit_all waits for every child of its caller, so the traffic runs from here
  initial begin
    wait (feeding);
    fork
      feed();
      collect();
    join_none
  end

  function automatic void add_off(int ep, int peer, longint from, longint to, bit removed, int r);
    string how = "PEER_EN";
    if (removed) how = "EP_COUNT";
    off_ep.push_back(ep);
    off_peer.push_back(peer);
    off_round.push_back(r);
    off_removed.push_back(removed);
    off_from.push_back(from);
    off_to.push_back(to);
    $display("round %0d: ep%0d serves ep%0d no more from cycle %0d to %0d (%s)", r, ep, peer, from,
             to, how);
  endfunction

  // One single-cell packet per class as soon as ep serves peer again, so that a flow still
  // holding credit from before would send at once
  function automatic void probe(int ep, int peer);
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      rsf_packet p = tb_top.h.drv[ep].send(peer, c, MIN_LEN);
      loosen(p);
      given.push_back(p);
    end
  endfunction

  function automatic int refresh_at(int r, int ep);
    return round_refresh[r*TB_NUM_EP+ep];
  endfunction

  // REFRESH of the source at random, of the destination within what keeps both from counting a
  // live peer lost, and the smaller of the two at the other endpoints
  task automatic set_refresh(int src, int dst);
    int at_src = $urandom_range(REFRESH_MAX, REFRESH_MIN);
    int low = (at_src + REFRESH_GUARD) / (LOSS_TICKS - 1) + TICK_OFFSET + 1;
    int high = (LOSS_TICKS - 1) * (at_src - TICK_OFFSET) - REFRESH_GUARD;
    int at_dst;
    if (low < REFRESH_MIN) low = REFRESH_MIN;
    if (high > REFRESH_MAX) high = REFRESH_MAX;
    at_dst = $urandom_range(high, low);
    for (int e = 0; e < TB_NUM_EP; e++) begin
      int value = e == src ? at_src : e == dst ? at_dst : (at_src < at_dst ? at_src : at_dst);
      round_refresh.push_back(value);
      tb_top.h.write_reg(e, RSF_REG_REFRESH, value);
    end
  endtask

  // (a) The destination clears its PEER_EN bit for the source for more than six source ticks
  task automatic far_disable(int r, int src, int dst);
    longint from;
    longint to;
    int hold = LOSS_TICKS * (refresh_at(r, src) - TICK_OFFSET) + $urandom_range(4_000, 300);
    tb_top.h.write_reg_at(dst, RSF_REG_PEER_EN, ALL_PEERS & ~(32'h1 << src), from);
    tb_top.h.wait_cycles(hold);
    tb_top.h.write_reg_at(dst, RSF_REG_PEER_EN, ALL_PEERS, to);
    probe(dst, src);
    add_off(dst, src, from, to, 0, r);
  endtask

  // (b) The destination's EP_COUNT drops to the source's number for one superframe
  task automatic far_shrink(int r, int src, int dst);
    longint boundary;
    longint from;
    fork
      tb_top.h.commit_all(16'h1 << dst, RSF_REG_EP_COUNT, src, RSF_REG_ACT_EP_COUNT, boundary);
    join
    from = boundary + COUNT_LAG;
    fork
      tb_top.h.commit_all(16'h1 << dst, RSF_REG_EP_COUNT, TB_NUM_EP, RSF_REG_ACT_EP_COUNT, boundary);
    join
    probe(dst, src);
    add_off(dst, src, from, boundary + COUNT_LAG, 1, r);
  endtask

  // (c) Both ends clear each other's bit, at different times and for different lengths. Each
  // stretch lasts 2 to 9 ticks of the other end, so either end may or may not count the other
  // lost meanwhile.
  task automatic both_disable(int r, int src, int dst);
    int ep[2];
    int peer[2];
    longint due_off[2];
    longint due_on[2];
    longint from[2];
    longint to[2];
    bit is_off[2];
    bit is_done[2];
    longint base = tb_top.h.cycle;
    int lag;

    ep[0] = dst;
    peer[0] = src;
    ep[1] = src;
    peer[1] = dst;
    for (int k = 0; k < 2; k++) begin
      int tick = refresh_at(r, peer[k]) - TICK_OFFSET;
      due_on[k] = $urandom_range(9 * tick, 2 * tick);
    end
    if (due_on[1] > due_on[0] - 100 && due_on[1] < due_on[0] + 100) due_on[1] = due_on[0] + 200;
    lag = $urandom_range(3 * (refresh_at(r, src) - TICK_OFFSET), 100);
    if ($urandom_range(1) != 0) begin
      due_off[0] = base;
      due_off[1] = base + lag;
    end else begin
      due_off[0] = base + lag;
      due_off[1] = base;
    end
    for (int k = 0; k < 2; k++) due_on[k] += due_off[k];

    is_off  = '{0, 0};
    is_done = '{0, 0};
    while (!is_done[0] || !is_done[1]) begin
      tb_top.h.wait_cycles(1);
      for (int k = 0; k < 2; k++)
      if (!is_off[k] && tb_top.h.cycle >= due_off[k]) begin
        tb_top.h.write_reg_at(ep[k], RSF_REG_PEER_EN, ALL_PEERS & ~(32'h1 << peer[k]), from[k]);
        is_off[k] = 1;
      end else if (is_off[k] && !is_done[k] && tb_top.h.cycle >= due_on[k]) begin
        tb_top.h.write_reg_at(ep[k], RSF_REG_PEER_EN, ALL_PEERS, to[k]);
        probe(ep[k], peer[k]);
        is_done[k] = 1;
      end
    end
    for (int k = 0; k < 2; k++) add_off(ep[k], peer[k], from[k], to[k], 0, r);
  endtask

  // Both ends hear each other again, and a packet each way taken after that arrives
  task automatic wait_served(int r, int src, int dst, output longint heard);
    longint since = tb_top.h.cycle;
    int first = given.size();
    bit heard_src = 0;
    bit heard_dst = 0;
    bit forward = 0;
    bit backward = 0;
    int scan = arrival_at.size();
    heard = -1;
    while (heard < 0 && tb_top.h.cycle - since < RESUME_LIMIT) begin
      tb_top.h.wait_cycles(32);
      for (; scan < arrival_at.size(); scan++)
      if (arrival_ctrl[scan]) begin
        if (arrival_ep[scan] == src) heard_src = 1;
        if (arrival_ep[scan] == dst) heard_dst = 1;
      end
      if (heard_src && heard_dst) heard = tb_top.h.cycle;
    end
    if (heard < 0) begin
      tb_top.h.sb.error($sformatf("round %0d: ep%0d and ep%0d did not hear each other within %0d cycles",
                                  r, src, dst, RESUME_LIMIT));
      return;
    end
    while (!(forward && backward) && tb_top.h.cycle - heard < RESUME_LIMIT) begin
      tb_top.h.wait_cycles(64);
      for (int i = first; i < given.size(); i++)
      if (given[i].accept_time > heard + EDGE && given[i].deliver_time != 0) begin
        if (given[i].src == src && given[i].dst == dst) forward = 1;
        if (given[i].src == dst && given[i].dst == src) backward = 1;
      end
    end
    $display("round %0d: both ends heard each other %0d cycles after the last change, traffic %s",
             r, heard - since, (forward && backward) ? "flows both ways" : "has not resumed");
    if (!forward)
      tb_top.h.sb.error($sformatf("round %0d: no packet from ep%0d to ep%0d arrived in %0d cycles",
                                  r, src, dst, RESUME_LIMIT));
    if (!backward)
      tb_top.h.sb.error($sformatf("round %0d: no packet from ep%0d to ep%0d arrived in %0d cycles",
                                  r, dst, src, RESUME_LIMIT));
  endtask

  // Every packet between the pair taken since both ends heard each other again arrives before the
  // next round can disturb it
  task automatic wait_delivered(int r, int src, int dst, longint heard);
    longint taken_by = tb_top.h.cycle;
    longint start = tb_top.h.cycle;
    int waiting;
    do begin
      waiting = 0;
      foreach (given[i])
      if (in_pair(given[i].src, given[i].dst, src, dst) && given[i].accept_time > heard + EDGE &&
          given[i].accept_time <= taken_by && given[i].deliver_time == 0)
        waiting++;
      if (waiting != 0) tb_top.h.wait_cycles(256);
    end while (waiting != 0 && tb_top.h.cycle - start < RESUME_LIMIT);
    $display("round %0d: the packets between ep%0d and ep%0d taken after cycle %0d arrived %0d cycles later%s",
             r, src, dst, heard + EDGE, tb_top.h.cycle - taken_by,
             waiting != 0 ? $sformatf(", except %0d", waiting) : "");
    if (waiting != 0)
      tb_top.h.sb.error($sformatf("round %0d: %0d packets between ep%0d and ep%0d taken from cycle %0d to %0d still not delivered %0d cycles later",
                                  r, waiting, src, dst, heard + EDGE, taken_by, RESUME_LIMIT));
  endtask

  task automatic run_round(int r);
    string name[3] = '{"PEER_EN at the destination", "EP_COUNT at the destination",
                       "PEER_EN at both ends"};
    int which = $urandom_range(2);
    int src;
    int dst;
    int start_counts[2][4];
    int end_counts[2][4];
    int reasons[4] = '{RSF_DROP_ROB_UNSYNCED, RSF_DROP_RX_SRC_DISABLED, RSF_DROP_ING_FLUSH,
                       RSF_DROP_ING_DEST};
    longint settle;
    longint heard;

    // The source must lie beyond the count the destination drops to
    if (which == 1) begin
      src = TB_NUM_EP - 1;
      dst = $urandom_range(TB_NUM_EP - 2);
    end else begin
      src = $urandom_range(TB_NUM_EP - 1);
      do dst = $urandom_range(TB_NUM_EP - 1); while (dst == src);
    end
    round_src.push_back(src);
    round_dst.push_back(dst);
    round_case.push_back(which);
    set_refresh(src, dst);
    $display("round %0d: %s, source ep%0d with REFRESH %0d, destination ep%0d with REFRESH %0d", r,
             name[which], src, refresh_at(r, src), dst, refresh_at(r, dst));

    // Refusals, resyncs and flushes that the specification predicts for a pair. ING_FLUSH,
    // ING_DEST and RX_SRC_DISABLED are checked at the end from the packets and the pins. A window
    // that held cells when its peer was counted lost drains them (ROB_RESYNC, RSM_RESYNC). A
    // packet whose cells were refused in part leaves a gap or a tail without its SOP at its
    // window (RSM_GAP, RSM_NO_SOP, RSM_LENGTH), and the sync that follows drops what the window
    // still holds. ROB_UNSYNCED is not among them. An end that stops serving a peer unsyncs its
    // own flows toward it once, so when the two serve each other again every flow with work asks
    // for a sync and waits for its grant before the next credit cell, whether or not the peer
    // counted this end lost meanwhile.
    foreach (reasons[i]) begin
      tb_top.h.read_drop(src, reasons[i], start_counts[0][i]);
      tb_top.h.read_drop(dst, reasons[i], start_counts[1][i]);
    end
    foreach (round_src[k])
    for (int side = 0; side < 2; side++) begin
      int ep = side == 0 ? round_src[k] : round_dst[k];
      tb_top.h.model.free_mask[ep][RSF_DROP_ING_FLUSH] = 1;
      tb_top.h.model.free_mask[ep][RSF_DROP_ING_DEST] = 1;
      tb_top.h.model.free_mask[ep][RSF_DROP_RX_SRC_DISABLED] = 1;
      tb_top.h.model.free_mask[ep][RSF_DROP_ROB_RESYNC] = 1;
      tb_top.h.model.free_mask[ep][RSF_DROP_RSM_RESYNC] = 1;
      tb_top.h.model.free_mask[ep][RSF_DROP_RSM_GAP] = 1;
      tb_top.h.model.free_mask[ep][RSF_DROP_RSM_NO_SOP] = 1;
      tb_top.h.model.free_mask[ep][RSF_DROP_RSM_LENGTH] = 1;
    end

    cur_round = r;
    cur_src = src;
    cur_dst = dst;
    round_log.push_back(tb_top.h.cycle);
    logging = 1;
    marking = 1;
    foreach (given[i])
    if (given[i].deliver_time == 0 && in_pair(given[i].src, given[i].dst, src, dst)) loosen(given[i]);

    // Every endpoint runs on its new REFRESH before anything changes
    settle = 3 * REFRESH_MAX + 500;
    tb_top.h.wait_cycles(settle);
    round_start.push_back(tb_top.h.cycle);
    case (which)
      0: far_disable(r, src, dst);
      1: far_shrink(r, src, dst);
      default: both_disable(r, src, dst);
    endcase
    wait_served(r, src, dst, heard);
    if (heard >= 0) wait_delivered(r, src, dst, heard);
    tb_top.h.wait_cycles(1_000);
    round_end.push_back(tb_top.h.cycle);
    marking = 0;
    logging = 0;

    foreach (reasons[i]) begin
      tb_top.h.read_drop(src, reasons[i], end_counts[0][i]);
      tb_top.h.read_drop(dst, reasons[i], end_counts[1][i]);
    end
    for (int side = 0; side < 2; side++)
      $display("round %0d: ep%0d ROB_UNSYNCED +%0d, RX_SRC_DISABLED +%0d, ING_FLUSH +%0d, ING_DEST +%0d",
               r, side == 0 ? src : dst, end_counts[side][0] - start_counts[side][0],
               end_counts[side][1] - start_counts[side][1], end_counts[side][2] - start_counts[side][2],
               end_counts[side][3] - start_counts[side][3]);
  endtask

  // A peer is lost once no control cell from it has been taken for six ticks of REFRESH - 63
  // cycles, and a peer that this endpoint does not serve is never lost. Its silence starts again
  // when it is served again. The tick phase is unknown, so a loss starts between five and six
  // ticks into a silence, and it ends when a control cell is taken or the peer stops being served.
  function automatic void find_losses(int r, int ep, int peer);
    longint times[$];
    int kinds[$];
    longint tick = refresh_at(r, ep) - TICK_OFFSET;
    longint since = round_log[r];
    bit serving = 1;

    // Control cells taken (0), and the ends of the stretches without service (1 stops, 2 serves)
    foreach (arrival_at[i]) begin
      bit refused = 0;
      if (arrival_round[i] != r || arrival_ep[i] != ep || arrival_src[i] != peer || !arrival_ctrl[i])
        continue;
      foreach (off_ep[k])
      if (off_round[k] == r && off_ep[k] == ep && off_peer[k] == peer &&
          arrival_at[i] >= off_from[k] && arrival_at[i] <= off_to[k])
        refused = 1;
      if (refused) continue;
      times.push_back(arrival_at[i]);
      kinds.push_back(0);
    end
    foreach (off_ep[k])
    if (off_round[k] == r && off_ep[k] == ep && off_peer[k] == peer) begin
      times.push_back(off_from[k]);
      kinds.push_back(1);
      times.push_back(off_to[k]);
      kinds.push_back(2);
    end
    for (int i = 1; i < times.size(); i++)
    for (int j = i; j > 0 && times[j] < times[j-1]; j--) begin
      longint t = times[j];
      int k = kinds[j];
      times[j] = times[j-1];
      kinds[j] = kinds[j-1];
      times[j-1] = t;
      kinds[j-1] = k;
    end
    times.push_back(round_end[r]);
    kinds.push_back(3);

    foreach (times[i]) begin
      if (serving && times[i] - since > (LOSS_TICKS - 1) * tick - LOSS_SLACK) begin
        string tail = "";
        if (kinds[i] == 3) tail = ", the end of the round";
        loss_ep.push_back(ep);
        loss_peer.push_back(peer);
        loss_round.push_back(r);
        loss_start_early.push_back(since + (LOSS_TICKS - 1) * tick - LOSS_SLACK);
        loss_start_late.push_back(since + LOSS_TICKS * tick + LOSS_SLACK);
        loss_end_early.push_back(times[i]);
        loss_end_late.push_back(times[i] + LOSS_SLACK);
        $display("round %0d: ep%0d may count ep%0d lost from cycle %0d (surely from %0d) to %0d%s",
                 r, ep, peer, since + (LOSS_TICKS - 1) * tick, since + LOSS_TICKS * tick,
                 times[i], tail);
        if (kinds[i] == 3)
          tb_top.h.sb.error($sformatf("round %0d: ep%0d heard nothing from ep%0d at the end of the round",
                                      r, ep, peer));
      end
      case (kinds[i])
        0: if (serving) since = times[i];
        1: serving = 0;
        2: begin
          serving = 1;
          since = times[i];
        end
        default: ;
      endcase
    end
  endfunction

  // Once both ends serve each other again, every flow between them with work asks for a sync and
  // waits for its grant before its next credit cell, so a cell that leaves after that is never
  // refused or dropped as unsynced
  function automatic void find_back(int r);
    longint back = round_start[r];
    foreach (off_ep[k]) if (off_round[k] == r && off_to[k] > back) back = off_to[k];
    round_back.push_back(back);
  endfunction

  // While a destination is not served, at most the packet in progress and the one charged behind
  // it start toward it
  function automatic void check_starts();
    foreach (off_ep[k]) begin
      int late = 0;
      longint last = -1;
      for (int i = 0; i < sops[off_ep[k]][off_peer[k]].size(); i++) begin
        longint at = sops[off_ep[k]][off_peer[k]][i];
        if (at <= off_from[k] || at >= off_to[k]) continue;
        late++;
        last = at;
      end
      $display("round %0d: %0d packets from ep%0d to ep%0d started after it stopped serving it%s",
               off_round[k], late, off_ep[k], off_peer[k],
               late != 0 ? $sformatf(", the last at +%0d", last - off_from[k]) : "");
      if (late > 2)
        tb_top.h.sb.error($sformatf(
            "round %0d: %0d packets from ep%0d to ep%0d started after cycle %0d, at most the packet in progress and the charged one may",
            off_round[k], late, off_ep[k], off_peer[k], off_from[k]));
      if (last > off_from[k] + STARTED_BOUND)
        tb_top.h.sb.error($sformatf(
            "round %0d: a packet from ep%0d to ep%0d started at cycle %0d, %0d cycles after it stopped serving it",
            off_round[k], off_ep[k], off_peer[k], last, last - off_from[k]));
    end
  endfunction

  // Cells from a peer that is not served are refused at the receive filter, control cells too
  task automatic check_refused(int base[TB_NUM_EP]);
    int low[TB_NUM_EP];
    int high[TB_NUM_EP];
    foreach (low[e]) begin
      low[e]  = 0;
      high[e] = 0;
    end
    foreach (off_ep[k])
    foreach (arrival_at[i])
    if (arrival_ep[i] == off_ep[k] && arrival_src[i] == off_peer[k] && arrival_round[i] == off_round[k]) begin
      if (arrival_at[i] > off_from[k] + EDGE && arrival_at[i] < off_to[k] - EDGE) low[off_ep[k]]++;
      if (arrival_at[i] >= off_from[k] - EDGE && arrival_at[i] <= off_to[k] + EDGE) high[off_ep[k]]++;
    end
    for (int e = 0; e < TB_NUM_EP; e++) begin
      int now;
      tb_top.h.read_drop(e, RSF_DROP_RX_SRC_DISABLED, now);
      $display("ep%0d: RX_SRC_DISABLED grew by %0d, cells from peers it did not serve %0d to %0d", e,
               now - base[e], low[e], high[e]);
      if (now - base[e] < low[e] || now - base[e] > high[e])
        tb_top.h.sb.error($sformatf("ep%0d: RX_SRC_DISABLED grew by %0d, the refused cells number %0d to %0d",
                                    e, now - base[e], low[e], high[e]));
    end
  endtask

  // Each packet that was never delivered is explained by the stretches. One that reached the port
  // while its destination was not served is ING_DEST, one that reached it while the destination
  // was surely lost is flushed, and one queued when a loss or a removal began is flushed too.
  // Packets near an edge may go to either counter. A packet that left whole may be lost at its
  // destination when the destination refused one of its cells, or when it started before the
  // source served the destination again (before both served each other again, for a source that
  // never stopped) and left or arrived after the round began.
  task automatic account(int dest_base[TB_NUM_EP], int flush_base[TB_NUM_EP]);
    int dest_sure[TB_NUM_EP];
    int flush_sure[TB_NUM_EP];
    int edge_cells[TB_NUM_EP][$];
    int lost_whole[TB_NUM_EP];
    int delivered = 0;
    int unexplained = 0;

    foreach (dest_sure[e]) begin
      dest_sure[e] = 0;
      flush_sure[e] = 0;
      lost_whole[e] = 0;
    end
    foreach (given[i]) begin
      rsf_packet p = given[i];
      longint key = packet_key(rsf_flow(p.src, p.dst, p.cls), p.pkt_no);
      int sent = sent_cells.exists(key) ? sent_cells[key] : 0;
      int cells = p.num_cells();
      longint at = p.accept_time;
      bit off_sure = 0;
      bit lost_sure = 0;
      bit near = 0;
      bit flushed_later = 0;

      if (at == 0) begin
        tb_top.h.sb.error($sformatf("packet %0d of flow %0d>%0d c%0d was never taken", p.pkt_no,
                                    p.src, p.dst, p.cls));
        continue;
      end
      foreach (off_ep[k])
      if (off_ep[k] == p.src && off_peer[k] == p.dst) begin
        if (at > off_from[k] + EDGE && at < off_to[k] - EDGE) off_sure = 1;
        else if (at >= off_from[k] - EDGE && at <= off_to[k] + EDGE) near = 1;
        if (off_removed[k] && off_from[k] - EDGE > at && off_from[k] - at < FLUSH_REACH)
          flushed_later = 1;
      end
      foreach (loss_ep[k])
      if (loss_ep[k] == p.src && loss_peer[k] == p.dst) begin
        if (at > loss_start_late[k] + EDGE && at < loss_end_early[k] - EDGE) lost_sure = 1;
        else if (at >= loss_start_early[k] - EDGE && at <= loss_end_late[k] + EDGE) near = 1;
        if (loss_start_early[k] - EDGE > at && loss_start_early[k] - at < FLUSH_REACH)
          flushed_later = 1;
      end

      if (p.deliver_time != 0) begin
        string state = "counted lost";
        if (off_sure) state = "did not serve";
        delivered++;
        if (off_sure || lost_sure)
          tb_top.h.sb.error($sformatf(
              "packet %0d of flow %0d>%0d c%0d reached the port at cycle %0d while ep%0d %s ep%0d, and was delivered",
              p.pkt_no, p.src, p.dst, p.cls, at, p.src, state, p.dst));
        continue;
      end
      if (sent != 0 && sent < cells) begin
        tb_top.h.sb.error($sformatf(
            "packet %0d of flow %0d>%0d c%0d taken at cycle %0d left in part, %0d of %0d cells, the last at cycle %0d",
            p.pkt_no, p.src, p.dst, p.cls, at, sent, cells, last_start[key]));
        continue;
      end
      if (sent == cells) begin
        bit excused = 0;
        foreach (off_ep[k])
        if (off_ep[k] == p.dst && off_peer[k] == p.src && arrived_first.exists(key) &&
            arrived_last[key] >= off_from[k] - EDGE && arrived_first[key] <= off_to[k] + EDGE)
          excused = 1;
        foreach (round_src[r])
        if (in_pair(p.src, p.dst, round_src[r], round_dst[r])) begin
          longint back = round_back[r];
          foreach (off_ep[k])
          if (off_round[k] == r && off_ep[k] == p.src && off_peer[k] == p.dst && off_to[k] < back)
            back = off_to[k];
          if (first_start[key] <= back + SEND_SLACK &&
              (last_start[key] >= round_start[r] - FLIGHT ||
               (arrived_last.exists(key) && arrived_last[key] >= round_start[r] - FLIGHT)))
            excused = 1;
        end
        if (excused) lost_whole[p.src]++;
        else begin
          unexplained++;
          tb_top.h.sb.error($sformatf(
              "packet %0d of flow %0d>%0d c%0d taken at cycle %0d left whole by cycle %0d and was never delivered",
              p.pkt_no, p.src, p.dst, p.cls, at, last_start[key]));
        end
        continue;
      end
      if (off_sure) dest_sure[p.src]++;
      else if (lost_sure) flush_sure[p.src] += cells;
      else if (near) edge_cells[p.src].push_back(cells);
      else if (flushed_later) flush_sure[p.src] += cells;
      else begin
        unexplained++;
        tb_top.h.sb.error($sformatf(
            "packet %0d of flow %0d>%0d c%0d taken at cycle %0d never left, and no refusal, loss or removal explains it",
            p.pkt_no, p.src, p.dst, p.cls, at));
      end
    end
    $display("%0d packets given, %0d delivered, %0d lost without explanation", given.size(),
             delivered, unexplained);

    for (int e = 0; e < TB_NUM_EP; e++) begin
      int dest_now;
      int flush_now;
      int total = 0;
      bit reach[longint];
      tb_top.h.read_drop(e, RSF_DROP_ING_DEST, dest_now);
      tb_top.h.read_drop(e, RSF_DROP_ING_FLUSH, flush_now);

      // Every packet at an edge went to exactly one of the two counters
      reach[0] = 1;
      for (int i = 0; i < edge_cells[e].size(); i++) begin
        longint keys[$];
        total += edge_cells[e][i];
        foreach (reach[k]) keys.push_back(k);
        foreach (keys[k]) begin
          reach[keys[k]+(longint'(1)<<32)] = 1;
          reach[keys[k]+edge_cells[e][i]] = 1;
        end
      end
      $display("ep%0d: ING_DEST grew by %0d (%0d, plus up to %0d at edges), ING_FLUSH by %0d (%0d, plus up to %0d), %0d packets left whole and were lost at their destination",
               e, dest_now - dest_base[e], dest_sure[e], edge_cells[e].size(),
               flush_now - flush_base[e], flush_sure[e], total, lost_whole[e]);
      if (dest_now - dest_base[e] < dest_sure[e] || flush_now - flush_base[e] < flush_sure[e] ||
          !reach.exists((longint'(dest_now - dest_base[e] - dest_sure[e]) << 32) +
                        (flush_now - flush_base[e] - flush_sure[e])))
        tb_top.h.sb.error($sformatf(
            "ep%0d: ING_DEST grew by %0d and ING_FLUSH by %0d, which the packets that never left do not explain",
            e, dest_now - dest_base[e], flush_now - flush_base[e]));
    end
  endtask

  initial if (tb_top.h.selected("top_peer_en_far")) begin
    int dest_base[TB_NUM_EP];
    int flush_base[TB_NUM_EP];
    int refused_base[TB_NUM_EP];
    int unsynced;

    tb_top.h.wait_cycles(8);
    monitoring = 1;
    tb_top.h.cfg.watchdog_cycles = 1_500_000;
    tb_top.h.bring_up();
    for (int e = 0; e < TB_NUM_EP; e++) begin
      tb_top.h.read_drop(e, RSF_DROP_ING_DEST, dest_base[e]);
      tb_top.h.read_drop(e, RSF_DROP_ING_FLUSH, flush_base[e]);
      tb_top.h.read_drop(e, RSF_DROP_RX_SRC_DISABLED, refused_base[e]);
      for (int p = 0; p < TB_NUM_PLANES; p++) tb_top.h.plane[p].log_in[e] = 1;
    end
    collecting = 1;
    feeding = 1;
    tb_top.h.wait_cycles(4_000);

    for (int r = 0; r < ROUNDS; r++) run_round(r);

    // One packet of every class each way between every pair that took part must still arrive
    feeding = 0;
    foreach (round_src[r])
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      given.push_back(tb_top.h.drv[round_src[r]].send(round_dst[r], c, $urandom_range(MAX_LEN, MIN_LEN)));
      given.push_back(tb_top.h.drv[round_dst[r]].send(round_src[r], c, $urandom_range(MAX_LEN, MIN_LEN)));
    end
    tb_top.h.wait_quiescent(200_000, 2 * REFRESH_MAX + 512);
    tb_top.h.wait_cycles(64);
    collecting = 0;
    monitoring = 0;

    foreach (round_src[r]) begin
      find_losses(r, round_src[r], round_dst[r]);
      find_losses(r, round_dst[r], round_src[r]);
      find_back(r);
    end
    check_starts();
    check_refused(refused_base);
    account(dest_base, flush_base);
    for (int e = 0; e < TB_NUM_EP; e++) begin
      tb_top.h.read_drop(e, RSF_DROP_ROB_UNSYNCED, unsynced);
      $display("ep%0d: ROB_UNSYNCED %0d", e, unsynced);
    end
    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_peer_en_far");
  end
endmodule
