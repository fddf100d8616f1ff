// A destination's PEER_EN bit clears at a loaded source and is set again

module tb_top_peer_en_hold;
  import rsf_tb_pkg::*;

  localparam int ROUNDS = 8;
  localparam int MIN_LEN = 64;
  localparam int MAX_LEN = 1024;
  localparam int MAX_CELLS = (MAX_LEN + RSF_CELL_BYTES - 1) / RSF_CELL_BYTES;
  localparam int FLOW_DEPTH = 3;
  localparam int PORT_DEPTH = 4;
  localparam int SOURCE_REFRESH_MIN = 320;
  localparam int SOURCE_REFRESH_MAX = 1000;
  localparam int DEST_REFRESH_MIN = 320;
  localparam int DEST_REFRESH_MAX = 2048;
  localparam bit [31:0] ALL_PEERS = (1 << TB_NUM_EP) - 1;

  // Only the packet whose go is given and the one charged behind it may start after the clear.
  // Four planes give four slots per 18 cycles, and control cells to one peer are at least 32
  // cycles apart, so the three peers' control cells and the keepalives take well under half of
  // them. The 16 cells of the longest packet and the SOP cell of the charged one then need at
  // most 2 * 17 slots of a single plane, and we add two slots for the choice and a link credit.
  localparam int START_BOUND = (2 * (MAX_CELLS + 1) + 2) * RSF_SLOT_CYCLES;

  // A control cell picked for the peer just before the clear reads its lanes from both tables,
  // is offered, and may then give way to data for up to eight slots of its plane. One more slot
  // covers the read and the wait for the plane's slot.
  localparam int CTRL_SLACK = 9 * RSF_SLOT_CYCLES;

  localparam int WARM_MIN = 3_000;
  localparam int WARM_MAX = 6_000;
  localparam int RESUME_SOPS = 3;
  localparam int RESUME_LIMIT = 40_000;
  localparam int DRAIN_LIMIT = 60_000;
  localparam int SETTLE = 2_000;

  int source;
  int dest;
  bit feeding;
  bit watching;
  bit hold_dest;
  bit cleared;
  bit reopened;

  rsf_packet queued_at_clear[$];
  rsf_packet refused[$];
  rsf_packet after_set[$];

  // Cells of the round's source to its destination, and grants coming back
  longint ctrl_time[$];
  longint sop_time[$];
  int sop_class[$];
  longint sync_time[RSF_NUM_CLASSES][$];
  int sync_epoch[RSF_NUM_CLASSES][$];
  longint grant_time[RSF_NUM_CLASSES][$];
  int grant_epoch[RSF_NUM_CLASSES][$];

  int lost_rounds;
  int kept_rounds;

  function automatic int port_packets(int flow);
    rsf_host_driver port = tb_top.h.drv[source];
    int count = 0;
    if (port.current != null && rsf_flow(port.current.src, port.current.dst, port.current.cls) == flow)
      count++;
    foreach (port.queue[i])
    if (rsf_flow(port.queue[i].src, port.queue[i].dst, port.queue[i].cls) == flow) count++;
    return count;
  endfunction

  function automatic int dest_at_port();
    int count = 0;
    for (int c = 0; c < RSF_NUM_CLASSES; c++) count += port_packets(rsf_flow(source, dest, c));
    return count;
  endfunction

  // Every flow of the source keeps FLOW_DEPTH packets queued or in flight. While the bit is clear
  // the destination's flows stay full, so each of its classes keeps one refused packet at the port.
  task automatic feed();
    forever begin
      while (feeding && tb_top.h.drv[source].queue.size() < PORT_DEPTH) begin
        int peers[$];
        int classes[$];
        int pick;
        rsf_packet p;
        for (int peer = 0; peer < TB_NUM_EP; peer++) begin
          if (peer == source || (peer == dest && hold_dest)) continue;
          for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
            int flow = rsf_flow(source, peer, c);
            bit wanted;
            if (peer == dest && cleared) wanted = port_packets(flow) == 0;
            else wanted = tb_top.h.model.pending[flow].size() + port_packets(flow) < FLOW_DEPTH;
            if (wanted) begin
              peers.push_back(peer);
              classes.push_back(c);
            end
          end
        end
        if (peers.size() == 0) break;
        pick = $urandom_range(peers.size() - 1);
        p = tb_top.h.drv[source].send(peers[pick], classes[pick], $urandom_range(MAX_LEN, MIN_LEN));
        if (peers[pick] == dest && cleared) refused.push_back(p);
        else if (peers[pick] == dest && reopened) after_set.push_back(p);
      end
      tb_top.h.wait_cycles(4);
    end
  endtask

  function automatic void note_cell(int ep, rsf_cell item, longint start);
    rsf_hdr_t h = rsf_decode_hdr(item.hdr);
    if (ep == source && h.dst == dest) begin
      if (h.kind == RSF_KIND_CTRL && !item.payload[RSF_CTL_CLOSE]) begin
        ctrl_time.push_back(start);
        for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
          rsf_ctl_lane_t lane = rsf_decode_lane(item.payload, c);
          if (lane.req_valid && lane.req_sync) begin
            sync_time[c].push_back(start);
            sync_epoch[c].push_back(lane.req_epoch);
          end
        end
      end else if (h.kind == RSF_KIND_CREDIT && h.sop) begin
        sop_time.push_back(start);
        sop_class.push_back(h.cls);
      end
    end else if (ep == dest && h.dst == source && h.kind == RSF_KIND_CTRL) begin
      for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
        rsf_ctl_lane_t lane = rsf_decode_lane(item.payload, c);
        if (lane.gnt_valid && !lane.gnt_resync) begin
          grant_time[c].push_back(start);
          grant_epoch[c].push_back(lane.gnt_epoch);
        end
      end
    end
  endfunction

  task automatic watch_cells();
    rsf_cell cells[$];
    longint starts[$];
    forever begin
      tb_top.h.wait_cycles(1);
      for (int e = 0; e < TB_NUM_EP; e++) begin
        tb_top.h.take_sent(e, cells, starts);
        if (watching) foreach (cells[i]) note_cell(e, cells[i], starts[i]);
      end
    end
  endtask

  initial begin
    wait (watching);
    fork
      feed();
      watch_cells();
    join_none
  end

  function automatic void forget_round();
    queued_at_clear.delete();
    refused.delete();
    after_set.delete();
    ctrl_time.delete();
    sop_time.delete();
    sop_class.delete();
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      sync_time[c].delete();
      sync_epoch[c].delete();
      grant_time[c].delete();
      grant_epoch[c].delete();
    end
  endfunction

  // No packet for the destination is on the port when the bit changes, so the ingress check of
  // every packet has one answer
  task automatic clear_port();
    hold_dest = 1;
    while (dest_at_port() != 0) tb_top.h.wait_cycles(1);
  endtask

  function automatic int sops_after(int cls, longint from);
    int count = 0;
    foreach (sop_time[i]) if (sop_time[i] > from && sop_class[i] == cls) count++;
    return count;
  endfunction

  function automatic bit resumed(longint from);
    for (int c = 0; c < RSF_NUM_CLASSES; c++) if (sops_after(c, from) < RESUME_SOPS) return 0;
    return 1;
  endfunction

  function automatic bit port_busy();
    return tb_top.h.model.outstanding_required() != 0 || !tb_top.h.drv[source].idle();
  endfunction

  // While the bit is clear no packet to the destination is started beyond the one being sent and
  // the one charged behind it, and no control cell goes to it
  function automatic void check_starts(int round, longint clear_at, longint set_at);
    int late = 0;
    longint last = -1;
    int stray = 0;
    foreach (sop_time[i])
    if (sop_time[i] > clear_at && sop_time[i] < set_at) begin
      late++;
      last = sop_time[i];
    end
    foreach (ctrl_time[i])
    if (ctrl_time[i] > clear_at + CTRL_SLACK && ctrl_time[i] < set_at) begin
      stray++;
      $display("round %0d: control cell to ep%0d at +%0d after the clear", round, dest,
               ctrl_time[i] - clear_at);
    end
    $display("round %0d: %0d packets to ep%0d started after the clear%s, %0d control cells to it after +%0d",
             round, late, dest, last >= 0 ? $sformatf(", the last at +%0d", last - clear_at) : "",
             stray, CTRL_SLACK);
    if (late > 2)
      tb_top.h.sb.error($sformatf(
          "round %0d: %0d packets to ep%0d started while its PEER_EN bit was clear at ep%0d, at most the packet in progress and the charged one may",
          round, late, dest, source));
    if (last > clear_at + START_BOUND)
      tb_top.h.sb.error($sformatf(
          "round %0d: a packet to ep%0d started at cycle %0d, %0d cycles after its PEER_EN bit cleared (bound %0d)",
          round, dest, last, last - clear_at, START_BOUND));
    if (stray != 0)
      tb_top.h.sb.error($sformatf(
          "round %0d: ep%0d sent %0d control cells to ep%0d while its PEER_EN bit was clear",
          round, source, stray, dest));
  endfunction

  // The destination counts the source lost after six of its ticks without a control cell, and
  // the plane latency blurs the silence it sees by the latency spread
  function automatic void judge_silence(int round, longint clear_at, longint set_at, int tick);
    longint silent_from = -1;
    longint silent_to = -1;
    longint spread = tb_top.h.plane[0].lat_max - tb_top.h.plane[0].lat_min;
    longint silence;
    string verdict;
    foreach (ctrl_time[i]) begin
      if (ctrl_time[i] <= clear_at + CTRL_SLACK) silent_from = ctrl_time[i];
      if (ctrl_time[i] >= set_at && silent_to < 0) silent_to = ctrl_time[i];
    end
    if (silent_from < 0 || silent_to < 0) begin
      tb_top.h.sb.error($sformatf("round %0d: no control cell to ep%0d %s", round, dest,
                                  silent_from < 0 ? "before the clear" : "after the set"));
      return;
    end
    silence = silent_to - silent_from;
    if (silence - spread > 6 * tick) begin
      verdict = "counted lost";
      lost_rounds++;
    end else if (silence + spread <= 5 * tick) begin
      verdict = "not counted lost";
      kept_rounds++;
    end else verdict = "perhaps counted lost";
    $display("round %0d: ep%0d silent toward ep%0d for about %0d cycles, ticks of %0d, %s", round,
             source, dest, silence, tick, verdict);
  endfunction

  // The first new packet of every class after the set follows a sync request of its class and the
  // grant that answers it
  function automatic void check_resync(int round, longint set_at);
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      longint first = -1;
      int last_sync = -1;
      longint asked = -1;
      longint granted = -1;
      foreach (sop_time[i]) if (first < 0 && sop_time[i] > set_at && sop_class[i] == c) first = sop_time[i];
      if (first < 0) begin
        tb_top.h.sb.error($sformatf("round %0d: no packet of class %0d to ep%0d started after the set",
                                    round, c, dest));
        continue;
      end
      foreach (sync_time[c][i]) if (sync_time[c][i] > set_at && sync_time[c][i] < first) last_sync = i;
      if (last_sync < 0) begin
        tb_top.h.sb.error($sformatf(
            "round %0d: first packet of class %0d to ep%0d started at +%0d after the set with no sync request before it",
            round, c, dest, first - set_at));
        continue;
      end
      foreach (sync_time[c][i])
      if (asked < 0 && sync_time[c][i] > set_at && sync_epoch[c][i] == sync_epoch[c][last_sync])
        asked = sync_time[c][i];
      foreach (grant_time[c][i])
      if (granted < 0 && grant_time[c][i] > asked + RSF_CELL_BEATS && grant_time[c][i] < first &&
          grant_epoch[c][i] == sync_epoch[c][last_sync])
        granted = grant_time[c][i];
      $display("round %0d: class %0d to ep%0d asked for sync with epoch %0d at +%0d, granted at +%0d, first SOP at +%0d",
               round, c, dest, sync_epoch[c][last_sync], asked - set_at,
               granted < 0 ? -1 : granted - set_at, first - set_at);
      if (granted < 0)
        tb_top.h.sb.error($sformatf(
            "round %0d: first packet of class %0d to ep%0d started at +%0d with no grant of epoch %0d sent after its sync request",
            round, c, dest, first - set_at, sync_epoch[c][last_sync]));
    end
  endfunction

  function automatic void check_kept(int round, string what, rsf_packet packets[$]);
    int missing = 0;
    string first = "";
    foreach (packets[i])
    if (packets[i].deliver_time == 0) begin
      if (missing == 0)
        first = $sformatf("packet %0d of class %0d (%0d bytes)", packets[i].pkt_no, packets[i].cls,
                          packets[i].len);
      missing++;
    end
    $display("round %0d: %0d packets %s, %0d never delivered", round, packets.size(), what, missing);
    if (missing != 0)
      tb_top.h.sb.error($sformatf("round %0d: %0d of %0d packets %s were never delivered, the first %s",
                                  round, missing, packets.size(), what, first));
  endfunction

  task automatic run_round(int round, bit short_hold);
    int source_refresh;
    int dest_refresh;
    int tick;
    int hold;
    int short_max;
    longint clear_at;
    longint set_at;
    longint start;
    int dest_base, dest_now;
    int flush_base, flush_now;
    int disabled_base, disabled_now;
    int unsynced_base, unsynced_now;
    bit [31:0] resync_base;
    bit [31:0] resync_now;

    source = $urandom_range(TB_NUM_EP - 1);
    dest = (source + 1 + $urandom_range(TB_NUM_EP - 2)) % TB_NUM_EP;
    // A live peer must never be counted lost. Six ticks of the source (REFRESH - 63 each) stay
    // above the destination's REFRESH with room for the plane latency, and the other endpoints
    // take the source's REFRESH. The largest value is written first, so that no endpoint runs on
    // a short tick while a peer still refreshes at a long old period.
    source_refresh = $urandom_range(SOURCE_REFRESH_MAX, SOURCE_REFRESH_MIN);
    dest_refresh = $urandom_range(DEST_REFRESH_MIN > 4 * (source_refresh - 63) ? DEST_REFRESH_MIN :
                                  (4 * (source_refresh - 63) < DEST_REFRESH_MAX ?
                                   4 * (source_refresh - 63) : DEST_REFRESH_MAX),
                                  DEST_REFRESH_MIN);
    tick = dest_refresh - 63;
    if (dest_refresh >= source_refresh) tb_top.h.write_reg(dest, RSF_REG_REFRESH, dest_refresh);
    for (int e = 0; e < TB_NUM_EP; e++)
    if (e != dest) tb_top.h.write_reg(e, RSF_REG_REFRESH, source_refresh);
    if (dest_refresh < source_refresh) tb_top.h.write_reg(dest, RSF_REG_REFRESH, dest_refresh);

    // The source refuses the destination's control cells around the edges of the hold
    tb_top.h.model.free_mask[source][RSF_DROP_RX_SRC_DISABLED] = 1;
    tb_top.h.model.free_mask[source][RSF_DROP_CTL_STALE] = 1;

    tb_top.h.read_drop(source, RSF_DROP_ING_DEST, dest_base);
    tb_top.h.read_drop(source, RSF_DROP_ING_FLUSH, flush_base);
    tb_top.h.read_drop(source, RSF_DROP_RX_SRC_DISABLED, disabled_base);
    tb_top.h.read_drop(dest, RSF_DROP_ROB_UNSYNCED, unsynced_base);
    tb_top.h.read_reg(dest, RSF_REG_RESYNC_CNT, resync_base);

    forget_round();
    hold_dest = 0;
    cleared = 0;
    reopened = 0;
    watching = 1;
    feeding = 1;
    tb_top.h.wait_cycles($urandom_range(WARM_MAX, WARM_MIN));

    // Clear
    clear_port();
    tb_top.h.write_reg_at(source, RSF_REG_PEER_EN, ALL_PEERS & ~(32'h1 << dest), clear_at);
    tb_top.h.model.ing_peer_en[source][dest] = 0;
    for (int c = 0; c < RSF_NUM_CLASSES; c++)
    foreach (tb_top.h.model.pending[rsf_flow(source, dest, c)][i])
    queued_at_clear.push_back(tb_top.h.model.pending[rsf_flow(source, dest, c)][i]);
    cleared = 1;
    hold_dest = 0;
    tb_top.h.wait_cycles(16);
    tb_top.h.model.src_refused[source][dest] = 1;

    // A short hold stays clear of the five ticks after which the destination may count the source
    // lost, where the tick allows it. A long one passes six ticks with the latency spread to spare.
    short_max = 5 * tick - 600 > START_BOUND + 200 ? 5 * tick - 600 : START_BOUND + 200;
    if (short_hold) hold = $urandom_range(short_max, START_BOUND + 200);
    else hold = $urandom_range(6 * tick + 4_000, 6 * tick + 600);
    $display("round %0d: ep%0d REFRESH %0d, ep%0d REFRESH %0d, PEER_EN bit %0d cleared at cycle %0d for %0d cycles with %0d packets queued for it",
             round, source, source_refresh, dest, dest_refresh, dest, clear_at, hold,
             queued_at_clear.size());
    tb_top.h.wait_cycles(hold);

    // Set again
    clear_port();
    tb_top.h.model.src_refused[source][dest] = 0;
    tb_top.h.write_reg_at(source, RSF_REG_PEER_EN, ALL_PEERS, set_at);
    tb_top.h.model.ing_peer_en[source][dest] = 1;
    cleared = 0;
    reopened = 1;
    hold_dest = 0;

    start = tb_top.h.cycle;
    while (!resumed(set_at) && tb_top.h.cycle - start < RESUME_LIMIT) tb_top.h.wait_cycles(32);
    feeding = 0;
    start = tb_top.h.cycle;
    while (port_busy() && tb_top.h.cycle - start < DRAIN_LIMIT) tb_top.h.wait_cycles(32);
    if (port_busy())
      tb_top.h.sb.error($sformatf("round %0d: %0d packets still outstanding %0d cycles after the feed stopped",
                                  round, tb_top.h.model.outstanding_required(), DRAIN_LIMIT));
    tb_top.h.wait_cycles(SETTLE);

    check_starts(round, clear_at, set_at);
    judge_silence(round, clear_at, set_at, tick);
    check_resync(round, set_at);
    check_kept(round, $sformatf("queued for ep%0d at the clear", dest), queued_at_clear);
    check_kept(round, $sformatf("given for ep%0d after the set", dest), after_set);

    tb_top.h.read_drop(source, RSF_DROP_ING_DEST, dest_now);
    tb_top.h.read_drop(source, RSF_DROP_ING_FLUSH, flush_now);
    tb_top.h.read_drop(source, RSF_DROP_RX_SRC_DISABLED, disabled_now);
    tb_top.h.read_drop(dest, RSF_DROP_ROB_UNSYNCED, unsynced_now);
    tb_top.h.read_reg(dest, RSF_REG_RESYNC_CNT, resync_now);
    $display("round %0d: ep%0d ING_DEST +%0d for %0d refused packets, ING_FLUSH +%0d, RX_SRC_DISABLED +%0d; ep%0d ROB_UNSYNCED +%0d, RESYNC_CNT +%0d",
             round, source, dest_now - dest_base, refused.size(), flush_now - flush_base,
             disabled_now - disabled_base, dest, unsynced_now - unsynced_base,
             resync_now - resync_base);
    if (dest_now - dest_base != refused.size())
      tb_top.h.sb.error($sformatf("round %0d: ep%0d ING_DEST grew by %0d, %0d packets for ep%0d came while its bit was clear",
                                  round, source, dest_now - dest_base, refused.size(), dest));
    foreach (refused[i])
    if (refused[i].deliver_time != 0)
      tb_top.h.sb.error($sformatf("round %0d: packet %0d of class %0d given while ep%0d was not enabled was delivered",
                                  round, refused[i].pkt_no, refused[i].cls, dest));
    if (flush_now != flush_base)
      tb_top.h.sb.error($sformatf("round %0d: ep%0d ING_FLUSH grew by %0d, but nothing is flushed for a peer held by PEER_EN",
                                  round, source, flush_now - flush_base));
    if (unsynced_now != unsynced_base)
      tb_top.h.sb.error($sformatf("round %0d: ep%0d dropped %0d cells of ep%0d as ROB_UNSYNCED",
                                  round, dest, unsynced_now - unsynced_base, source));
    watching = 0;
  endtask

  initial if (tb_top.h.selected("top_peer_en_hold")) begin
    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 1_500_000;
    tb_top.h.bring_up();

    for (int e = 0; e < TB_NUM_EP; e++) begin
      tb_top.h.model.ing_ep_count[e] = tb_top.h.cfg.num_ep;
      tb_top.h.model.ing_peer_en[e]  = ALL_PEERS;
    end
    tb_top.h.model.ing_checks = 1;
    for (int p = 0; p < TB_NUM_PLANES; p++)
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.plane[p].log_in[e] = 1;

    // Two rounds in eight end the hold before the destination can count the source lost
    for (int round = 0; round < ROUNDS; round++) run_round(round, round % 4 == 1);

    $display("%0d rounds counted lost at the destination, %0d not, %0d undecided", lost_rounds,
             kept_rounds, ROUNDS - lost_rounds - kept_rounds);
    if (lost_rounds == 0) tb_top.h.sb.error("no round lasted long enough for the destination to count the source lost");

    tb_top.h.wait_quiescent(100_000, 2 * RSF_DEF_REFRESH + 512);
    for (int p = 0; p < TB_NUM_PLANES; p++)
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.plane[p].log_in[e] = 0;
    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_peer_en_hold");
  end
endmodule
