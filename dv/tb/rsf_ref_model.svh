// Transaction-level reference model of a four-endpoint fabric

typedef enum int {
  FAULT_DATA,
  FAULT_NEW_GRANT,
  FAULT_NEW_REQ
} rsf_fault_kind_e;

typedef enum int {
  FAULT_DROP,
  FAULT_CORRUPT
} rsf_fault_action_e;

class rsf_fault_rule;
  rsf_fault_kind_e kind;
  rsf_fault_action_e action;
  int src;
  int dst;
  int cls;
  int pkt_no = -1;
  int cell_no = -1;
  int min_cells = 1;
  int plane = -1;
  longint after = 0;
  bit fired;
  longint fired_time;
  int fired_plane;
  int fired_seq;
  int fired_value;
endclass

// Fate of a scheduled cell at the destination
typedef enum int {
  SCHED_IN_FLIGHT,
  SCHED_RELEASE,
  SCHED_DROP,
  SCHED_EITHER,
  SCHED_DISCARD
} rsf_sched_verdict_e;

// A scheduled cell from the source plane port to the destination host port
class rsf_sched_cell;
  int src;
  int dst;
  int cls;
  int plane;
  int seq;
  int pkt_no;
  int cell_no;
  int len;
  int stamp;
  longint sent;
  longint stamp_time = -1;
  int delay;
  longint release_time;
  longint arrived = -1;
  rsf_sched_verdict_e verdict = SCHED_IN_FLIGHT;
  int reason = -1;
  longint due = -1;
  longint due_alt = -1;
  longint shown = -1;
  bit held_off;
  bit abort_here;
  bit abort_seen;
  int part_seen = -1;
  // First cell after cells dropped at the source while a packet was open at the destination
  bit after_open_gap;
endclass

// Cells due at one destination in one cycle
class rsf_sched_due;
  rsf_sched_cell cells[$];
endclass

// One calendar bank, entries as written over APB
class rsf_sched_calendar;
  bit [7:0] entry[TB_NUM_PLANES][RSF_SLOTS];
endclass

class rsf_ref_model;
  rsf_tb_config cfg;

  // Packets accepted by ingress and not yet delivered, per flow
  int next_pkt_no[TB_NUM_FLOWS];
  rsf_packet pending[TB_NUM_FLOWS][$];
  int accepted_count;
  int packets_in[RSF_NUM_EP];
  bit was_reset[RSF_NUM_EP];
  int aborted_count;

  // Predicted drop counters; free reasons are only printed
  int exp_drop[RSF_NUM_EP][RSF_NUM_DROPS];
  bit [RSF_NUM_DROPS-1:0] free_mask[RSF_NUM_EP];
  rsf_packet gap_packets[TB_NUM_FLOWS][int];
  // Late window drops and whole-packet drops that cells of unsure packets may add
  int window_maybe[RSF_NUM_EP];
  int gap_maybe[RSF_NUM_EP];

  // Control state as seen on the links
  int ctl_seq[RSF_NUM_EP][RSF_NUM_EP];

  bit ctl_seq_valid[RSF_NUM_EP][RSF_NUM_EP];

  // An endpoint in its quiet period keeps only restart announcements. The model ends the period
  // when a control cell of the endpoint other than an announcement reaches a peer, which is no
  // earlier than the endpoint itself, so no grant can come back to it before. After a reset that
  // cell must follow an announcement at the same peer, because cells sent before the reset are
  // still in flight for a while.
  bit quiet[RSF_NUM_EP];
  bit announced[RSF_NUM_EP][RSF_NUM_EP];

  // An endpoint sends no normal control cell in its quiet period, so an announcement that follows
  // one goes to a peer enabled after the quiet period and says nothing about its end
  bit normal_sent[RSF_NUM_EP];

  // The model judges control cells in arrival order, lower plane first within a cycle. The design
  // may take close cells of one peer in another order, so every cell judged since the receiver's
  // last reset is kept for the stale range at the end. The receiver's quiet period ends after the
  // last announcement it sent and before its first normal cell reached a peer.
  localparam int CTL_ORDER_WINDOW = rsf_ctl_stale_range::ORDER_WINDOW;
  rsf_ctl_arrival_t ctl_log[RSF_NUM_EP][RSF_NUM_EP][$];
  longint quiet_from[RSF_NUM_EP];
  longint quiet_until[RSF_NUM_EP];

  // Hold-off after a change between announcements and normal cells. The receiver drops the kind it
  // left for nine ticks of a timer that ticks every QUIET / 16 cycles, so for more than 8 and at
  // most 9 ticks from its own cycle of acceptance.
  int quiet_cycles = RSF_DEF_QUIET;
  bit ctl_last_restart[RSF_NUM_EP][RSF_NUM_EP];
  longint ctl_change_at[RSF_NUM_EP][RSF_NUM_EP];

  int limit[TB_NUM_FLOWS];
  bit limit_valid[TB_NUM_FLOWS];
  int seq_next[TB_NUM_FLOWS];
  // Newest packet number seen on the links per flow, -1 before the first
  int last_pkt[TB_NUM_FLOWS];
  bit seq_valid[TB_NUM_FLOWS];
  rsf_ctl_lane_t last_req[TB_NUM_FLOWS];
  bit req_seen[TB_NUM_FLOWS];
  int resync_grants;
  // Grants with resync per sending endpoint
  int resync_grants_from[RSF_NUM_EP];

  // Link statistics
  longint data_cells[TB_NUM_PLANES];
  longint ctrl_cells[TB_NUM_PLANES];
  longint keepalive_cells[TB_NUM_PLANES];

  rsf_fault_rule rules[$];

  // Endpoints taken out for good; packets to them may be lost
  bit ep_dead[RSF_NUM_EP];

  // Host packet checks at tlast, on only in tests that send bad packets, with the endpoint count
  // and PEER_EN each endpoint was given
  bit ing_checks;
  int ing_ep_count[RSF_NUM_EP];
  bit [15:0] ing_peer_en[RSF_NUM_EP];
  int ing_refused;

  // Sources a receiver filters out, so their control cells never reach the stale check
  bit src_refused[RSF_NUM_EP][RSF_NUM_EP];
  // Scheduled class. Cells that come within SCHED_RX_SLACK cycles of a drop rule may go either
  // way, because the cycle in which the destination judges a cell lies a few cycles after its last
  // beat at the receive pins.
  localparam int SCHED_CLOSE = 8;
  localparam int SCHED_FAR_MARGIN = 64;
  localparam int SCHED_RX_SLACK = 40;
  localparam int SCHED_STEP_NEAR = 4;
  localparam int SCHED_STEP_LATE_EXTRA = 12;
  localparam longint SCHED_FOREVER = 64'h7FFF_FFFF_FFFF_FFFF;

  bit sched_on;
  bit sched_armed;
  bit [TB_NUM_EP-1:0] lock_mask;
  bit locked[RSF_NUM_EP];
  longint tb_load;
  longint lock_pulse = -1;
  longint lock_latency;
  longint pulse_anchor;
  int pulses_off_grid;

  // Timebase as a list of steps: cal_time in cycle x is x + step_offset[i] from step_edge[i] on
  longint step_edge[$];
  longint step_offset[$];

  // After a forward step of S cycles every release queue drops its stepped cells one per 2 cycles.
  // A plane queue holds at most one cell per 18-cycle slot of the stretch stepped over, so the
  // cells due up to 2 * ceil(S / 18) + 12 cycles after the step may reach their head too late and
  // be dropped as late. Cells due from late_from[i] to before late_until[i] may go either way.
  longint late_from[$];
  longint late_until[$];

  // D per superframe, counted from the lock, and class modes per endpoint from a cycle on
  longint delay_from_sf[$];
  int delay_value[$];
  longint mode_from[RSF_NUM_EP][$];
  bit [7:0] mode_value[RSF_NUM_EP][$];
  int sched_part[RSF_NUM_EP];

  // Calendars in force per endpoint from a superframe on
  longint cal_from_sf[RSF_NUM_EP][$];
  rsf_sched_calendar cal_active[RSF_NUM_EP][$];

  rsf_sched_cell sched_cells[longint];
  rsf_sched_cell sched_list[$];
  rsf_sched_due due_at[longint];
  rsf_sched_cell held[RSF_NUM_EP][$];
  rsf_sched_cell plane_tail[RSF_NUM_EP][TB_NUM_PLANES];
  int sched_seq_next[TB_NUM_FLOWS];
  bit sched_seq_valid[TB_NUM_FLOWS];
  int packet_kind[longint];
  int packet_broken[longint];
  bit packet_loose[longint];
  bit stream_cut[TB_NUM_FLOWS];

  int sched_maybe[RSF_NUM_EP][RSF_NUM_DROPS];
  int sched_arrived[RSF_NUM_EP];
  int sched_shown[RSF_NUM_EP];
  int sched_discarded[RSF_NUM_EP];
  int sched_lost;
  int ing_sched_dropped;

  // Scheduled cells a source dropped at their load, found as skips in its sequence, and the last
  // cell each flow sent
  int sched_src_dropped[RSF_NUM_EP];
  int sched_last_pkt[TB_NUM_FLOWS];
  int sched_last_cell[TB_NUM_FLOWS];
  int sched_last_len[TB_NUM_FLOWS];
  bit gap_absorbed[longint];

  function new(rsf_tb_config settings);
    cfg = settings;
    foreach (last_pkt[f]) last_pkt[f] = -1;
    foreach (quiet[e]) quiet[e] = 1;
    foreach (announced[e, peer]) announced[e][peer] = 1;
    foreach (ctl_change_at[e, peer]) ctl_change_at[e][peer] = -1;
    foreach (quiet_until[e]) quiet_until[e] = SCHED_FOREVER;
  endfunction

  function rsf_packet new_packet(int src, int dst, int cls, int len);
    int flow = rsf_flow(src, dst, cls);
    rsf_packet p = new(src, dst, cls, next_pkt_no[flow], len);
    next_pkt_no[flow]++;
    return p;
  endfunction

  // Ingress took the last beat
  function void accepted(rsf_packet p, longint now);
    p.accept_time = now;
    if (ing_checks) begin
      int reason = ingress_verdict(p);
      if (reason >= 0) begin
        exp_drop[p.src][reason]++;
        ing_refused++;
        return;
      end
    end
    if (sched_on && class_mode(p.src, p.cls, now) == RSF_MODE_SCHED && !locked[p.src]) begin
      exp_drop[p.src][RSF_DROP_ING_SCHED_UNLOCKED]++;
      ing_sched_dropped++;
      p.must_lose   = 1;
      p.loss_reason = "scheduled packet while not locked";
      pending[rsf_flow(p.src, p.dst, p.cls)].push_back(p);
      accepted_count++;
      return;
    end
    if (ep_dead[p.dst]) begin
      p.may_lose = 1;
      p.loss_reason = "destination dead";
    end
    pending[rsf_flow(p.src, p.dst, p.cls)].push_back(p);
    accepted_count++;
    packets_in[p.src]++;
  endfunction

  // Ingress checks in drop counter order. Every beat before the last counts 16 bytes and the
  // last beat its enabled bytes, which must be bytes 0 to n-1 for some n of at least 1. More
  // than 128 beats is a giant whatever the last beat holds.
  function int ingress_verdict(rsf_packet p);
    int bytes = 0;
    bit keep_bad = 0;
    int last = p.num_beats() - 1;
    for (int b = 0; b <= last; b++) begin
      bit [RSF_AXIS_KEEP_W-1:0] keep = p.beat_keep(b);
      bytes += (b < last) ? RSF_AXIS_KEEP_W : $countones(keep);
      if (b < last && keep != '1) keep_bad = 1;
      if (b == last && (keep == 0 || ((17'(keep) + 17'd1) & 17'(keep)) != 0)) keep_bad = 1;
    end
    if (bytes < RSF_MIN_PKT_BYTES) return RSF_DROP_ING_RUNT;
    if (bytes > RSF_MAX_PKT_BYTES || last >= RSF_MAX_PKT_BYTES / RSF_AXIS_KEEP_W)
      return RSF_DROP_ING_GIANT;
    if (keep_bad) return RSF_DROP_ING_TKEEP;
    if (p.dst >= ing_ep_count[p.src] || !ing_peer_en[p.src][p.dst] || p.dst == p.src)
      return RSF_DROP_ING_DEST;
    return -1;
  endfunction

  // Receive filter of endpoint ep in filter order; -1 when the cell passes
  function int rx_filter_verdict(int ep, bit [63:0] hdr, bit [RSF_CELL_BITS-1:0] payload,
                                 int ep_count, bit [15:0] peer_en);
    rsf_hdr_t h = rsf_decode_hdr(hdr);
    bit framed = h.kind == RSF_KIND_CTRL || h.kind == RSF_KIND_KEEPALIVE;
    if (!rsf_hdr_crc_ok(hdr)) return RSF_DROP_RX_HDR_CRC;
    if (framed && rsf_crc16(payload) != payload[RSF_CTL_CRC_HI:RSF_CTL_CRC_LO])
      return RSF_DROP_RX_CTL_CRC;
    if (h.kind == RSF_KIND_KEEPALIVE ? h.src != ep : h.dst != ep) return RSF_DROP_RX_MISROUTE;
    if (h.kind != RSF_KIND_KEEPALIVE && (h.src >= ep_count || !peer_en[h.src]))
      return RSF_DROP_RX_SRC_DISABLED;
    return -1;
  endfunction

  // A packet cut off on the host port by a reset of its endpoint
  function void aborted(rsf_packet p);
    aborted_count++;
  endfunction

  function int outstanding();
    int total = 0;
    foreach (pending[f]) total += pending[f].size();
    return total;
  endfunction

  // A scheduled packet with no cell sent two superframes after its last beat is not waited for.
  // It is then taken as dropped at ingress when the test ends.
  function int outstanding_required(longint now = -1);
    int total = 0;
    foreach (pending[f])
    foreach (pending[f][i]) begin
      rsf_packet p = pending[f][i];
      if (p.may_lose || p.must_lose) continue;
      if (now >= 0 && now - p.accept_time > 2 * RSF_SF_CYCLES && sched_unsent(p)) continue;
      total++;
    end
    return total;
  endfunction

  function bit sched_unsent(rsf_packet p);
    return sched_on && class_mode(p.src, p.cls, p.accept_time) == RSF_MODE_SCHED &&
        !packet_kind.exists(packet_key(rsf_flow(p.src, p.dst, p.cls), p.pkt_no));
  endfunction

  // The cap of a scheduled VOQ is not modelled, because the specification gives neither the cycle
  // in which a cell taken by a slot leaves the VOQ count nor the one in which it frees its buffer
  // cell. A scheduled packet of which no cell was sent while a later packet of its VOQ was, or
  // none by the end of the test, is taken as dropped at tlast. ING_SCHED_CAP must then read
  // exactly the number taken.
  function bit take_sched_cap_drop(rsf_packet p);
    if (p.may_lose || p.must_lose || !sched_unsent(p)) return 0;
    p.must_lose = 1;
    p.loss_reason = "scheduled packet dropped at ingress";
    exp_drop[p.src][RSF_DROP_ING_SCHED_CAP]++;
    packets_in[p.src]--;
    return 1;
  endfunction

  function bit sched_in_flight(rsf_packet p);
    for (int n = 0; n < RSF_MAX_PKT_CELLS; n++) begin
      longint key = sched_key(p.src, p.dst, p.cls, p.pkt_no, n);
      if (sched_cells.exists(key) && sched_cells[key].verdict == SCHED_IN_FLIGHT) return 1;
    end
    return 0;
  endfunction

  // First cell of a scheduled packet at a plane input. Packets of its VOQ ahead of it that sent
  // nothing were dropped at ingress.
  function void sched_packet_started(int flow, int pkt_no);
    foreach (pending[flow][i]) begin
      if (pending[flow][i].pkt_no == pkt_no) break;
      void'(take_sched_cap_drop(pending[flow][i]));
    end
  endfunction

  function rsf_packet find_pending(int src, int dst, int cls, int pkt_no);
    int flow = rsf_flow(src, dst, cls);
    foreach (pending[flow][i]) if (pending[flow][i].pkt_no == pkt_no) return pending[flow][i];
    return null;
  endfunction

  // A credit data cell of a packet was lost in the fabric
  function void cell_lost(int src, int dst, int cls, int pkt_no, string why, bit sop = 0,
                          bit eop = 0);
    int flow = rsf_flow(src, dst, cls);
    rsf_packet p = gap_packets[flow].exists(pkt_no) ? gap_packets[flow][pkt_no] :
        find_pending(src, dst, cls, pkt_no);
    if (p == null || (p.must_lose && p.cells_lost == 0)) return;
    if (!p.must_lose) begin
      p.must_lose   = 1;
      p.loss_reason = why;
      gap_packets[flow][pkt_no] = p;
    end
    p.cells_lost++;
    if (sop) p.sop_lost = 1;
    if (eop) p.eop_lost = 1;
  endfunction

  // Reassembly drops owed for the packets toward dst that lost cells. A packet that lost every cell
  // never shows, and one whose SOP went in the same gap as the end of a packet discarded without
  // its SOP is taken for the rest of that packet.
  function int gap_group(int dst);
    int total = 0;
    for (int src = 0; src < RSF_NUM_EP; src++) begin
      for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
        int flow = rsf_flow(src, dst, c);
        foreach (gap_packets[flow][n]) begin
          rsf_packet p = gap_packets[flow][n];
          if (p.cells_lost >= p.num_cells()) continue;
          if (p.sop_lost && open_end_before(flow, n)) continue;
          if (gap_absorbed.exists(packet_key(flow, n))) continue;
          total++;
        end
      end
    end
    return total;
  endfunction

  // Whether the last earlier packet of the flow that reached the destination lost its SOP and EOP
  function bit open_end_before(int flow, int pkt_no);
    for (int n = pkt_no - 1; gap_packets[flow].exists(n); n--) begin
      rsf_packet q = gap_packets[flow][n];
      if (q.cells_lost < q.num_cells()) return q.sop_lost && q.eop_lost;
    end
    return 0;
  endfunction

  // A credit data cell that may reach its window after the window skipped it. It then adds one
  // window drop, and its packet is dropped whole.
  function void cell_unsure(int src, int dst, int cls, int pkt_no, string why);
    rsf_packet p = find_pending(src, dst, cls, pkt_no);
    if (p == null) return;
    window_maybe[dst]++;
    if (p.may_lose || p.must_lose) return;
    p.may_lose = 1;
    p.loss_reason = why;
    if (p.num_cells() > 1) gap_maybe[dst]++;
  endfunction

  // Reset of one endpoint: its flows may lose packets and its counters restart
  function void endpoint_reset(int ep);
    foreach (pending[f]) begin
      foreach (pending[f][i]) begin
        if (pending[f][i].src == ep || pending[f][i].dst == ep) begin
          pending[f][i].may_lose = 1;
          pending[f][i].loss_reason = "endpoint reset";
        end
      end
    end
    for (int r = 0; r < RSF_NUM_DROPS; r++) exp_drop[ep][r] = 0;
    quiet_from[ep] = 0;
    quiet_until[ep] = SCHED_FOREVER;
    sched_reset(ep);
    was_reset[ep] = 1;
    quiet[ep] = 1;
    normal_sent[ep] = 0;
    for (int src = 0; src < RSF_NUM_EP; src++)
    for (int c = 0; c < RSF_NUM_CLASSES; c++) gap_packets[rsf_flow(src, ep, c)].delete();
    window_maybe[ep] = 0;
    gap_maybe[ep] = 0;
    // Stale control, window and reassembly drops around a restart are counted but not predicted
    for (int peer = 0; peer < RSF_NUM_EP; peer++) begin
      ctl_seq_valid[ep][peer] = 0;
      ctl_change_at[ep][peer] = -1;
      ctl_log[ep][peer].delete();
      announced[ep][peer] = 0;
      free_mask[peer][RSF_DROP_ING_FLUSH] = 1;
      for (int r = RSF_DROP_CTL_STALE; r < RSF_NUM_DROPS; r++) free_mask[peer][r] = 1;
      // A peer keeps the limit of its own flows toward ep until the announcement reaches it
      for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
        forget_flow(rsf_flow(ep, peer, c));
        seq_valid[rsf_flow(peer, ep, c)] = 0;
        req_seen[rsf_flow(peer, ep, c)] = 0;
      end
    end
  endfunction

  // A reset clears the lock and the scheduled state of the endpoint. Cells it held may still be
  // shown in the cycles before the reset, and its counters start again from zero.
  function void sched_reset(int ep);
    locked[ep] = 0;
    foreach (held[ep][i]) if (held[ep][i].verdict == SCHED_RELEASE) loosen_packet(held[ep][i]);
    held[ep].delete();
    for (int p = 0; p < TB_NUM_PLANES; p++) plane_tail[ep][p] = null;
    for (int r = 0; r < RSF_NUM_DROPS; r++) sched_maybe[ep][r] = 0;
    sched_arrived[ep] = 0;
    sched_shown[ep] = 0;
    sched_discarded[ep] = 0;
    for (int peer = 0; peer < RSF_NUM_EP; peer++)
    for (int c = 0; c < RSF_NUM_CLASSES; c++) sched_seq_valid[rsf_flow(ep, peer, c)] = 0;
  endfunction

  function void forget_flow(int flow);
    limit_valid[flow] = 0;
    seq_valid[flow] = 0;
    req_seen[flow] = 0;
  endfunction

  // Control cell delivered to ep; returns 1 if the receiver keeps it. Cells that reach one endpoint
  // in the same cycle are taken lower plane first, which is the order the planes are stepped in.
  function bit control_delivered(int ep, rsf_hdr_t h, bit [RSF_CELL_BITS-1:0] payload,
                                 longint now, int plane = 0);
    bit restart = payload[RSF_CTL_RESTART];
    int peer = h.src;

    if (restart) announced[peer][ep] = 1;
    else if (announced[peer][ep] && quiet[peer]) begin
      quiet[peer] = 0;
      quiet_until[peer] = now;
    end
    if (src_refused[ep][peer]) return 0;
    // A close cell goes to the resequencer alone and never meets the control sequence check
    if (payload[RSF_CTL_CLOSE]) return 0;
    log_ctl(ep, peer, h.seq, restart, plane, now);

    // Kind left at the last change, still held off
    if (ctl_seq_valid[ep][peer] && ctl_change_at[ep][peer] >= 0 &&
        restart != ctl_last_restart[ep][peer]) begin
      longint tick = quiet_cycles / 16;
      longint since = now - ctl_change_at[ep][peer];
      if (since < 9 * tick + CTL_ORDER_WINDOW) begin
        bit counted = restart || !quiet[ep];
        if (counted) exp_drop[ep][RSF_DROP_CTL_STALE]++;
        return 0;
      end
    end
    if (quiet[ep] && !restart) return 0;

    if (!restart && ctl_seq_valid[ep][peer]) begin
      int ahead = rsf_seq_diff(h.seq, ctl_seq[ep][peer]);
      if (ahead == 0 || ahead >= RSF_SEQ_HALF) begin
        exp_drop[ep][RSF_DROP_CTL_STALE]++;
        return 0;
      end
    end
    if (ctl_seq_valid[ep][peer] && restart != ctl_last_restart[ep][peer])
      ctl_change_at[ep][peer] = now;
    ctl_last_restart[ep][peer] = restart;
    ctl_seq[ep][peer] = h.seq;
    ctl_seq_valid[ep][peer] = 1;

    // Flows toward a restarted peer are unsynced, and their next grant comes from its new life
    if (restart) for (int c = 0; c < RSF_NUM_CLASSES; c++) limit_valid[rsf_flow(ep, peer, c)] = 0;

    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      rsf_ctl_lane_t lane = rsf_decode_lane(payload, c);
      int req_flow = rsf_flow(peer, ep, c);
      int gnt_flow = rsf_flow(ep, peer, c);
      if (lane.req_valid) begin
        last_req[req_flow] = lane;
        req_seen[req_flow] = 1;
      end
      if (lane.gnt_valid) begin
        if (lane.gnt_resync) begin
          limit_valid[gnt_flow] = 0;
          resync_grants++;
          resync_grants_from[peer]++;
        end else if (!limit_valid[gnt_flow]) begin
          limit[gnt_flow] = lane.limit;
          limit_valid[gnt_flow] = 1;
        end else begin
          int ahead = rsf_seq_diff(lane.limit, limit[gnt_flow]);
          if (ahead > 0 && ahead < RSF_SEQ_HALF) limit[gnt_flow] = lane.limit;
        end
      end
    end
    return 1;
  endfunction

  function void log_ctl(int ep, int peer, int seq, bit restart, int plane, longint now);
    rsf_ctl_arrival_t arrival;
    arrival.start = now;
    arrival.plane = plane;
    arrival.seq = seq;
    arrival.restart = restart;
    ctl_log[ep][peer].push_back(arrival);
  endfunction

  // An announcement leaving ep bounds its quiet end from below. One sent after the model saw the
  // quiet period end is a design fault that the range does not hide.
  function void announcement_sent(int ep, longint start);
    if (quiet[ep] && !normal_sent[ep] && start - CTL_ORDER_WINDOW > quiet_from[ep])
      quiet_from[ep] = start - CTL_ORDER_WINDOW;
  endfunction

  // Smallest and largest CTL_STALE count at ep that any allowed judging order gives
  function void ctl_stale_range(int ep, output int low, output int high,
                                output int peer_low[RSF_NUM_EP], output int peer_high[RSF_NUM_EP]);
    rsf_ctl_stale_range bounds = new(quiet_cycles);
    bounds.range(ctl_log[ep], quiet_from[ep], quiet_until[ep], low, high, peer_low, peer_high);
  endfunction

  // Fault rules, checked on every cell entering a plane
  function void add_rule(rsf_fault_rule rule);
    rules.push_back(rule);
  endfunction

  function int match_fault(int plane, int ep, rsf_hdr_t h, bit [RSF_CELL_BITS-1:0] payload,
                           longint now);
    foreach (rules[i]) begin
      rsf_fault_rule rule = rules[i];
      bit hit = 0;
      if (rule.fired || now < rule.after) continue;
      if (rule.plane >= 0 && rule.plane != plane) continue;
      case (rule.kind)
        FAULT_DATA: begin
          int src, dst, cls, pkt_no, len, cell_no;
          if (h.kind == RSF_KIND_CREDIT && h.src == rule.src && h.dst == rule.dst &&
              h.cls == rule.cls && rsf_parse_tag(
                  payload, src, dst, cls, pkt_no, len, cell_no
              ))
            hit = (rule.pkt_no < 0 || rule.pkt_no == pkt_no) && (rule.cell_no < 0 || rule.cell_no == cell_no) &&
                  (len + RSF_CELL_BYTES - 1) / RSF_CELL_BYTES >= rule.min_cells;
        end
        FAULT_NEW_GRANT: begin
          if (h.kind == RSF_KIND_CTRL && h.src == rule.src && h.dst == rule.dst) begin
            rsf_ctl_lane_t lane = rsf_decode_lane(payload, rule.cls);
            int flow = rsf_flow(rule.dst, rule.src, rule.cls);
            hit = lane.gnt_valid && !lane.gnt_resync && limit_valid[flow] &&
                rsf_seq_diff(lane.limit, limit[flow]) > 0 &&
                rsf_seq_diff(lane.limit, limit[flow]) < RSF_SEQ_HALF;
            if (hit) rule.fired_value = lane.limit;
          end
        end
        FAULT_NEW_REQ: begin
          if (h.kind == RSF_KIND_CTRL && h.src == rule.src && h.dst == rule.dst) begin
            rsf_ctl_lane_t lane = rsf_decode_lane(payload, rule.cls);
            int flow = rsf_flow(rule.src, rule.dst, rule.cls);
            hit = lane.req_valid && !lane.req_sync && req_seen[flow] && lane.backlog != 0 &&
                  (lane.backlog != last_req[flow].backlog || lane.next_seq != last_req[flow].next_seq);
            if (hit) rule.fired_value = lane.next_seq + lane.backlog;
          end
        end
        default: hit = 0;
      endcase
      if (hit) begin
        rule.fired = 1;
        rule.fired_time = now;
        rule.fired_plane = plane;
        rule.fired_seq = h.seq;
        return rule.action == FAULT_DROP ? 1 : 2;
      end
    end
    return 0;
  endfunction

  function void clear_link_counts();
    for (int p = 0; p < TB_NUM_PLANES; p++) begin
      data_cells[p] = 0;
      ctrl_cells[p] = 0;
      keepalive_cells[p] = 0;
    end
  endfunction

  // Register reset values; mask marks the bits that are checked
  function bit reg_reset(bit [15:0] addr, output bit [31:0] value, output bit [31:0] mask);
    mask = 32'hFFFF_FFFF;
    case (addr)
      RSF_REG_ID: value = RSF_ID_VALUE;
      RSF_REG_CTRL: value = 32'h1 << RSF_CTRL_FAIL_SILENT;
      RSF_REG_EP_ID: value = 0;
      RSF_REG_PLANE_MASK, RSF_REG_ACT_PLANE_MASK: value = RSF_DEF_PLANE_MASK;
      RSF_REG_EP_COUNT, RSF_REG_ACT_EP_COUNT: value = RSF_DEF_EP_COUNT;
      RSF_REG_CLASS_MODE, RSF_REG_ACT_CLASS_MODE: value = RSF_DEF_CLASS_MODE;
      RSF_REG_DELAY, RSF_REG_ACT_DELAY: value = RSF_DEF_DELAY;
      RSF_REG_PEER_EN: value = RSF_DEF_PEER_EN;
      RSF_REG_KA_PERIOD: value = RSF_DEF_KA_PERIOD;
      RSF_REG_KA_TIMEOUT: value = RSF_DEF_KA_TIMEOUT;
      RSF_REG_REFRESH: value = RSF_DEF_REFRESH;
      RSF_REG_QUIET: value = RSF_DEF_QUIET;
      RSF_REG_GAP_TIMEOUT: value = RSF_DEF_GAP_TIMEOUT;
      RSF_REG_SCHED_TIMEOUT: value = RSF_DEF_SCHED_TIMEOUT;
      RSF_REG_SCHED_PART: value = RSF_DEF_SCHED_PART;
      RSF_REG_QUANTUM: value = RSF_DEF_QUANTUM;
      RSF_REG_DRAIN_RATE: value = RSF_DEF_DRAIN_RATE;
      RSF_REG_VOQ_CAP: value = RSF_DEF_VOQ_CAP;
      RSF_REG_TV_PERIOD: value = RSF_DEF_TV_PERIOD;
      RSF_REG_TB_LOAD_LO, RSF_REG_TB_LOAD_HI, RSF_REG_TB_CTRL: value = 0;
      RSF_REG_CAL_CTRL: value = 0;
      RSF_REG_INT_STATUS, RSF_REG_INT_ENABLE: value = 0;
      RSF_REG_FAULT_STATUS_LO, RSF_REG_FAULT_STATUS_HI: value = 0;
      RSF_REG_TX_CTRL, RSF_REG_RX_CTRL, RSF_REG_ECC_CORR, RSF_REG_RESYNC_CNT: value = 0;
      RSF_REG_PKTS_IN, RSF_REG_PKTS_OUT: value = 0;
      default: begin
        if (addr >= RSF_REG_DROP_BASE && addr < RSF_REG_DROP_BASE + 4 * RSF_NUM_DROPS) value = 0;
        else if (addr >= RSF_REG_TX_CELLS_BASE && addr < RSF_REG_RX_CELLS_BASE + 16) value = 0;
        else return 0;
      end
    endcase
    return 1;
  endfunction

  // Scheduled class: configuration as software applies it

  function int class_mode(int ep, int cls, longint now);
    bit [7:0] modes = RSF_DEF_CLASS_MODE;
    foreach (mode_from[ep][i]) if (mode_from[ep][i] <= now) modes = mode_value[ep][i];
    return modes[2*cls+:2];
  endfunction

  function void set_class_mode(int ep, bit [7:0] modes, longint from);
    mode_from[ep].push_back(from);
    mode_value[ep].push_back(modes);
  endfunction

  function void set_delay(longint from_sf, int delay);
    delay_from_sf.push_back(from_sf);
    delay_value.push_back(delay);
  endfunction

  function int delay_at(longint sf);
    int delay = RSF_DEF_DELAY;
    foreach (delay_from_sf[i]) if (delay_from_sf[i] <= sf) delay = delay_value[i];
    return delay;
  endfunction

  function void set_calendar(int ep, longint from_sf, rsf_sched_calendar calendar);
    cal_from_sf[ep].push_back(from_sf);
    cal_active[ep].push_back(calendar);
  endfunction

  function rsf_sched_calendar calendar_at(int ep, longint sf);
    rsf_sched_calendar found;
    foreach (cal_from_sf[ep][i]) if (cal_from_sf[ep][i] <= sf) found = cal_active[ep][i];
    return found;
  endfunction

  // Timebase

  function bit timebase_known();
    return step_edge.size() != 0;
  endfunction

  function longint time_at(longint at);
    int i = step_edge.size() - 1;
    while (i > 0 && step_edge[i] > at) i--;
    return at + step_offset[i];
  endfunction

  // First cycle at or after from in which the timebase reads t, -1 when a step jumps over it
  function longint edge_at(longint t, longint from);
    for (int i = 0; i < step_edge.size(); i++) begin
      longint x = t - step_offset[i];
      longint segment_end = i + 1 < step_edge.size() ? step_edge[i+1] : SCHED_FOREVER;
      if (x >= step_edge[i] && x < segment_end && x >= from) return x;
    end
    return -1;
  endfunction

  function longint superframe_of(longint t);
    if (t < tb_load) return -1 - (tb_load - t - 1) / RSF_SF_CYCLES;
    return (t - tb_load) / RSF_SF_CYCLES;
  endfunction

  // The 48-bit time of a 24-bit stamp sent in cycle sent
  function longint stamp_time(int stamp, longint sent);
    longint close_by = time_at(sent);
    longint diff = (longint'(stamp) - close_by) & 64'hFF_FFFF;
    if (diff >= 64'h80_0000) diff -= 64'h100_0000;
    return close_by + diff;
  endfunction

  // The first stamp after the lock fixes the offset between cycles and the timebase; returns the
  // cycles from the locking pulse at the pins to the cycle that reads TB_LOAD
  function longint learn_timebase(int stamp, longint sent);
    longint base = tb_load - lock_pulse;
    longint diff = (longint'(stamp) - sent - base) & 64'hFF_FFFF;
    longint offset;
    if (diff >= 64'h80_0000) diff -= 64'h100_0000;
    offset = base + diff;
    lock_latency = tb_load - offset - lock_pulse;
    step_edge.push_back(tb_load - offset);
    step_offset.push_back(offset);
    pulse_anchor = lock_pulse;
    return lock_latency;
  endfunction

  // Rising edge of sf_pulse at the pins. The first one after arming locks; later ones off the
  // grid step the timebase so that it reads the value of the nearest nominal boundary.
  function void sched_pulse(longint now);
    longint nominal;
    longint deviation;
    if (sched_armed && lock_pulse < 0) begin
      lock_pulse = now;
      for (int e = 0; e < TB_NUM_EP; e++) locked[e] = lock_mask[e];
      return;
    end
    if (!timebase_known()) return;
    nominal = pulse_anchor + ((now - pulse_anchor + RSF_SF_CYCLES / 2) / RSF_SF_CYCLES) * RSF_SF_CYCLES;
    deviation = now - nominal;
    if (deviation >= -1 && deviation <= 1) return;
    pulses_off_grid++;
    add_step(now + lock_latency, step_offset[$] - deviation, now);
    pulse_anchor = now;
  endfunction

  function void add_step(longint at, longint offset, longint now);
    longint forward = offset - step_offset[$];
    step_edge.push_back(at);
    step_offset.push_back(offset);
    if (forward > 0) begin
      late_from.push_back(at);
      late_until.push_back(at + 2 * ((forward + RSF_SLOT_CYCLES - 1) / RSF_SLOT_CYCLES) +
                           SCHED_STEP_LATE_EXTRA);
    end
    for (int e = 0; e < TB_NUM_EP; e++)
    foreach (held[e][i]) if (held[e][i].due >= now) retime(held[e][i], at, offset);
  endfunction

  function bit due_behind_step(longint due);
    foreach (late_from[i]) if (due >= late_from[i] && due < late_until[i]) return 1;
    return 0;
  endfunction

  // A held cell next to a step may leave on the old or the new grid or be dropped as late,
  // because the release is handed to the output a few cycles ahead
  function void retime(rsf_sched_cell c, longint at, longint offset);
    longint x = c.release_time - offset;
    if (c.due < at - SCHED_STEP_NEAR) return;
    unlist_due(c);
    if (c.due <= at + SCHED_STEP_NEAR || (x >= at && x <= at + SCHED_STEP_NEAR)) begin
      c.due_alt = x >= at ? x : -1;
      loosen(c, RSF_DROP_SCHED_LATE);
      list_due(c);
    end else if (x < at) begin
      if (c.verdict == SCHED_EITHER) c.due = -1;
      else judge(c, SCHED_DROP, RSF_DROP_SCHED_LATE);
    end else begin
      c.due = x;
      if (due_behind_step(x)) loosen(c, RSF_DROP_SCHED_LATE);
      list_due(c);
    end
  endfunction

  function void loosen(rsf_sched_cell c, int reason);
    if (c.verdict == SCHED_RELEASE) begin
      c.verdict = SCHED_EITHER;
      c.reason  = reason;
      if (reason >= 0) sched_maybe[c.dst][reason]++;
      mark_packet(c, 0);
    end
  endfunction

  // Scheduled cells at the plane input and at the destination

  function longint sched_key(int src, int dst, int cls, int pkt_no, int cell_no);
    return (longint'(rsf_flow(src, dst, cls)) << 32) | (longint'(pkt_no & 32'hFF_FFFF) << 6) | cell_no;
  endfunction

  function longint packet_key(int flow, int pkt_no);
    return (longint'(flow) << 32) | longint'(pkt_no & 32'hFF_FFFF);
  endfunction

  function rsf_sched_cell sched_sent(int plane, rsf_hdr_t h, int pkt_no, int cell_no, int len,
                                     longint sent);
    rsf_sched_cell c = new;
    c.src = h.src;
    c.dst = h.dst;
    c.cls = h.cls;
    c.plane = plane;
    c.seq = h.seq;
    c.pkt_no = pkt_no;
    c.cell_no = cell_no;
    c.len = len;
    c.stamp = h.stamp;
    c.sent = sent;
    if (timebase_known() && locked[c.src]) begin
      c.stamp_time = stamp_time(h.stamp, sent);
      c.delay = delay_at(superframe_of(c.stamp_time));
      c.release_time = c.stamp_time + c.delay;
    end
    sched_cells[sched_key(c.src, c.dst, c.cls, pkt_no, cell_no)] = c;
    sched_list.push_back(c);
    return c;
  endfunction

  function int cells_of(int len);
    return (len + RSF_CELL_BYTES - 1) / RSF_CELL_BYTES;
  endfunction

  // A skip in a source's scheduled sequence. The skipped cells were chosen for a slot whose plane
  // went down before the load, so each counts one TX_SCHED_MISS at the source and is lost like a
  // cell lost in a plane. open_before tells whether a packet of the flow was open at the
  // destination when the skip began. Returns 0 when the skipped numbers do not fit the cells
  // between the last cell of the flow and this one.
  function bit sched_source_skip(rsf_hdr_t h, int skip, int pkt_no, int cell_no, int len,
                                 longint now, output bit open_before);
    int flow = rsf_flow(h.src, h.dst, h.cls);
    int number = sched_last_pkt[flow];
    int next_cell = sched_last_cell[flow] + 1;
    int length = sched_last_len[flow];
    int first_seq = (h.seq - skip + TB_SEQ_MOD) % TB_SEQ_MOD;
    int lost_pkt[$];
    int lost_cell[$];
    int lost_len[$];

    open_before = next_cell < cells_of(length);
    while (!(number == pkt_no && next_cell == cell_no) && lost_pkt.size() <= skip) begin
      if (next_cell >= cells_of(length)) begin
        rsf_packet p;
        number++;
        next_cell = 0;
        if (number == pkt_no) length = len;
        else begin
          p = find_pending(h.src, h.dst, h.cls, number);
          if (p == null) return 0;
          length = p.len;
        end
      end else begin
        lost_pkt.push_back(number);
        lost_cell.push_back(next_cell);
        lost_len.push_back(length);
        next_cell++;
      end
    end
    if (lost_pkt.size() != skip || number != pkt_no || next_cell != cell_no) return 0;

    foreach (lost_pkt[i]) begin
      rsf_sched_cell c = new;
      longint key = packet_key(flow, lost_pkt[i]);
      c.src = h.src;
      c.dst = h.dst;
      c.cls = h.cls;
      c.plane = -1;
      c.seq = (first_seq + i) % TB_SEQ_MOD;
      c.pkt_no = lost_pkt[i];
      c.cell_no = lost_cell[i];
      c.len = lost_len[i];
      c.sent = now;
      c.verdict = SCHED_DROP;
      c.reason = RSF_DROP_TX_SCHED_MISS;
      sched_cells[sched_key(c.src, c.dst, c.cls, c.pkt_no, c.cell_no)] = c;
      if (c.cell_no == 0) sched_packet_started(flow, c.pkt_no);
      if (!packet_kind.exists(key)) packet_kind[key] = RSF_KIND_SCHED;
      if (!packet_broken.exists(key)) packet_broken[key] = c.cell_no;
      exp_drop[c.src][RSF_DROP_TX_SCHED_MISS]++;
      sched_src_dropped[c.src]++;
      cell_lost(c.src, c.dst, c.cls, c.pkt_no, "scheduled cell dropped at its load", c.cell_no == 0,
                c.cell_no + 1 == cells_of(c.len));
    end

    // The null beat that closes the open packet also takes this packet, which adds no count
    if (open_before && pkt_no != sched_last_pkt[flow] && gap_packets[flow].exists(pkt_no))
      gap_absorbed[packet_key(flow, pkt_no)] = 1;
    return 1;
  endfunction

  // The first cell after a source drop finds a packet open at the destination. It closes that
  // packet with a null beat in its own cycles and is discarded with the rest of its packet.
  function void close_open_packet(rsf_sched_cell c);
    int flow = rsf_flow(c.src, c.dst, c.cls);
    longint key = packet_key(flow, c.pkt_no);
    rsf_packet p;
    if (c.verdict == SCHED_EITHER) begin
      stream_cut[flow] = 1;
      loosen_packet(c);
      return;
    end
    if (c.verdict != SCHED_RELEASE && c.verdict != SCHED_DISCARD) return;
    if (!packet_broken.exists(key)) begin
      packet_broken[key] = -1;
      p = find_pending(c.src, c.dst, c.cls, c.pkt_no);
      if (p != null) begin
        p.must_lose   = 1;
        p.loss_reason = "discarded with the open packet ahead of it";
      end
    end
    if (c.verdict == SCHED_RELEASE) discard(c);
    c.abort_here = 1;
  endfunction

  function void list_due(rsf_sched_cell c);
    longint key = (longint'(c.dst) << 56) | c.due;
    if (c.due < 0) return;
    if (!due_at.exists(key)) due_at[key] = new;
    due_at[key].cells.push_back(c);
  endfunction

  function void unlist_due(rsf_sched_cell c);
    longint key = (longint'(c.dst) << 56) | c.due;
    if (c.due < 0 || !due_at.exists(key)) return;
    foreach (due_at[key].cells[i])
    if (due_at[key].cells[i] == c) begin
      due_at[key].cells.delete(i);
      break;
    end
  endfunction

  function rsf_sched_due take_due(int ep, longint now);
    longint key = (longint'(ep) << 56) | now;
    rsf_sched_due list;
    if (!due_at.exists(key)) return null;
    list = due_at[key];
    due_at.delete(key);
    return list;
  endfunction

  // Packet bookkeeping for a dropped or doubtful cell
  function void mark_packet(rsf_sched_cell c, bit sure);
    rsf_packet p = find_pending(c.src, c.dst, c.cls, c.pkt_no);
    if (p == null) return;
    if (sure) begin
      p.must_lose   = 1;
      p.loss_reason = $sformatf("scheduled cell %0d dropped (reason %0d)", c.cell_no, c.reason);
    end else begin
      p.may_lose = 1;
      if (p.loss_reason == "") p.loss_reason = "scheduled cell close to a drop rule";
    end
  endfunction

  function void judge(rsf_sched_cell c, rsf_sched_verdict_e verdict, int reason);
    c.verdict = verdict;
    c.reason  = reason;
    if (verdict == SCHED_DROP) begin
      exp_drop[c.dst][reason]++;
      mark_packet(c, 1);
      break_packet(c);
    end else if (verdict == SCHED_EITHER) begin
      if (reason >= 0) sched_maybe[c.dst][reason]++;
      mark_packet(c, 0);
      packet_loose[packet_key(rsf_flow(c.src, c.dst, c.cls), c.pkt_no)] = 1;
    end
  endfunction

  // The rest of a packet that lost a cell is discarded at release, and the first of those cells
  // carries the abort beat when the packet was already open on the host port
  function void break_packet(rsf_sched_cell c);
    int flow = rsf_flow(c.src, c.dst, c.cls);
    longint key = packet_key(flow, c.pkt_no);
    rsf_sched_cell next_cell = null;
    if (packet_broken.exists(key)) return;
    packet_broken[key] = c.cell_no;
    for (int n = c.cell_no + 1; n < RSF_MAX_PKT_CELLS; n++) begin
      longint cell_key = sched_key(c.src, c.dst, c.cls, c.pkt_no, n);
      if (!sched_cells.exists(cell_key)) continue;
      if (sched_cells[cell_key].verdict == SCHED_RELEASE) discard(sched_cells[cell_key]);
    end

    // A lost last cell leaves the packet open until the next cell of the stream or the scheduled
    // timeout closes it, and the specification leaves open what happens to that next cell
    if (c.cell_no == 0 || c.cell_no + 1 < (c.len + RSF_CELL_BYTES - 1) / RSF_CELL_BYTES) return;
    stream_cut[flow] = 1;
    foreach (held[c.dst][i]) begin
      rsf_sched_cell other = held[c.dst][i];
      if (rsf_flow(other.src, other.dst, other.cls) != flow || other.due <= c.due) continue;
      if (next_cell == null || other.due < next_cell.due) next_cell = other;
    end
    if (next_cell != null) loosen_packet(next_cell);
  endfunction

  function void loosen_packet(rsf_sched_cell c);
    loosen(c, -1);
    packet_loose[packet_key(rsf_flow(c.src, c.dst, c.cls), c.pkt_no)] = 1;
    for (int n = c.cell_no + 1; n < RSF_MAX_PKT_CELLS; n++) begin
      longint cell_key = sched_key(c.src, c.dst, c.cls, c.pkt_no, n);
      if (sched_cells.exists(cell_key)) loosen(sched_cells[cell_key], -1);
    end
  endfunction

  function void discard(rsf_sched_cell c);
    longint key = packet_key(rsf_flow(c.src, c.dst, c.cls), c.pkt_no);
    c.verdict = SCHED_DISCARD;
    c.abort_here = packet_broken[key] > 0 && c.cell_no == packet_broken[key] + 1;
    sched_discarded[c.dst]++;
  endfunction

  // Judges a scheduled cell whose last beat reached the destination pins in cycle arrived
  function void sched_arrival(rsf_sched_cell c, longint arrived);
    longint lead;
    int part;
    int held_surely = 0;
    int held_maybe = 0;
    rsf_sched_cell tail;
    rsf_sched_cell kept[$];

    c.arrived = arrived;
    sched_arrived[c.dst]++;
    if (!locked[c.dst]) begin
      judge(c, SCHED_DROP, RSF_DROP_SCHED_UNLOCKED);
      return;
    end
    if (c.stamp_time < 0) begin
      judge(c, SCHED_EITHER, -1);
      return;
    end

    // Release time against the rules of the arrival table, in table order
    lead = c.release_time - time_at(arrived);
    if (lead < SCHED_CLOSE) begin
      judge(c, SCHED_DROP, RSF_DROP_SCHED_LATE);
      return;
    end
    if (lead < SCHED_CLOSE + SCHED_RX_SLACK) begin
      judge(c, SCHED_EITHER, RSF_DROP_SCHED_LATE);
    end else if (lead > c.delay + SCHED_FAR_MARGIN + SCHED_RX_SLACK) begin
      judge(c, SCHED_DROP, RSF_DROP_SCHED_FAR);
      return;
    end else if (lead > c.delay + SCHED_FAR_MARGIN) begin
      judge(c, SCHED_EITHER, RSF_DROP_SCHED_FAR);
    end

    // After a decrease of D, a release of the new D that is not after the last release time of the
    // old D (boundary plus old D less one) is dropped. Near a late verdict the reason can be either.
    if (c.stamp_time >= tb_load) begin
      longint sf = superframe_of(c.stamp_time);
      if (sf > 0 && c.release_time < tb_load + sf * RSF_SF_CYCLES + delay_at(sf - 1)) begin
        if (c.verdict == SCHED_EITHER) begin
          sched_maybe[c.dst][RSF_DROP_SCHED_ORDER]++;
          c.due = -1;
          return;
        end
        judge(c, SCHED_DROP, RSF_DROP_SCHED_ORDER);
        return;
      end
    end

    // Partition space, counting cells from their arrival to the hand-over to the output
    foreach (held[c.dst][i]) begin
      rsf_sched_cell other = held[c.dst][i];
      longint leaves = other.due - RSF_SCHED_LEAD;
      if (other.due_alt - RSF_SCHED_LEAD > leaves) leaves = other.due_alt - RSF_SCHED_LEAD;
      if (other.verdict == SCHED_DROP || leaves + SCHED_RX_SLACK < arrived) continue;
      kept.push_back(other);
      if ((other.verdict == SCHED_RELEASE || other.verdict == SCHED_DISCARD) &&
          other.arrived + SCHED_RX_SLACK < arrived && leaves > arrived + SCHED_RX_SLACK)
        held_surely++;
      if (leaves + 2 > arrived) held_maybe++;
    end
    held[c.dst] = kept;
    part = sched_part[c.dst];

    // The destination can take this cell in before one that reached its pins a little earlier on
    // another plane, so a cell admitted with little room to spare may have lost its place
    foreach (kept[i]) begin
      rsf_sched_cell other = kept[i];
      if (other.part_seen < 0 || other.arrived + SCHED_RX_SLACK < arrived) continue;
      other.part_seen++;
      if (other.part_seen >= part) begin
        other.part_seen = -1;
        loosen(other, RSF_DROP_SCHED_PART_FULL);
        loosen_packet(other);
      end
    end

    if (c.verdict == SCHED_IN_FLIGHT) begin
      if (held_surely >= part) begin
        judge(c, SCHED_DROP, RSF_DROP_SCHED_PART_FULL);
        return;
      end
      if (held_maybe >= part) judge(c, SCHED_EITHER, RSF_DROP_SCHED_PART_FULL);
      else c.part_seen = held_maybe;
    end

    // Release order per plane
    tail = plane_tail[c.dst][c.plane];
    if (c.verdict == SCHED_IN_FLIGHT && tail != null && c.release_time <= tail.release_time) begin
      if (tail.verdict == SCHED_RELEASE || tail.verdict == SCHED_DISCARD) begin
        judge(c, SCHED_DROP, RSF_DROP_SCHED_ORDER);
        return;
      end
      judge(c, SCHED_EITHER, RSF_DROP_SCHED_ORDER);
    end

    if (c.verdict == SCHED_IN_FLIGHT) c.verdict = SCHED_RELEASE;
    c.due = edge_at(c.release_time, arrived);
    if (c.due < 0) begin
      judge(c, SCHED_DROP, RSF_DROP_SCHED_LATE);
      return;
    end
    if (c.verdict == SCHED_RELEASE && due_behind_step(c.due))
      judge(c, SCHED_EITHER, RSF_DROP_SCHED_LATE);
    plane_tail[c.dst][c.plane] = c;
    held[c.dst].push_back(c);
    // A cell ahead of the break can still arrive after it, on a slower plane
    if (c.verdict == SCHED_RELEASE &&
        packet_broken.exists(packet_key(rsf_flow(c.src, c.dst, c.cls), c.pkt_no)) &&
        c.cell_no > packet_broken[packet_key(rsf_flow(c.src, c.dst, c.cls), c.pkt_no)])
      discard(c);
    if (c.after_open_gap) close_open_packet(c);
    if (c.verdict == SCHED_RELEASE &&
        (packet_loose.exists(packet_key(rsf_flow(c.src, c.dst, c.cls), c.pkt_no)) ||
         stream_cut[rsf_flow(c.src, c.dst, c.cls)]))
      judge(c, SCHED_EITHER, -1);
    list_due(c);
  endfunction

  // The host held m_axis_tready low in the cycle before a due cell. With a beat waiting the cell
  // cannot start on time and is dropped. With the port idle the specification can be read either
  // way, so both outcomes pass.
  function void sched_held_off(rsf_sched_cell c, bit beat_waiting);
    if (!beat_waiting) begin
      if (c.verdict == SCHED_RELEASE) begin
        loosen_packet(c);
        c.reason = RSF_DROP_RSM_SCHED_BP;
        sched_maybe[c.dst][RSF_DROP_RSM_SCHED_BP]++;
      end
      return;
    end
    c.held_off = 1;
    if (c.verdict == SCHED_RELEASE) judge(c, SCHED_DROP, RSF_DROP_RSM_SCHED_BP);
    else if (c.verdict == SCHED_EITHER) sched_maybe[c.dst][RSF_DROP_RSM_SCHED_BP]++;
  endfunction
endclass
