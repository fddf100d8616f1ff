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

// A control cell as judged by the model, kept while it can still swap with a later one
typedef struct {
  longint finish;
  int plane;
  int seq;
  bit restart;
  int tracked;
  bit tracked_valid;
} rsf_ctl_seen_t;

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
  int gap_group[RSF_NUM_EP];

  // Control state as seen on the links
  int ctl_seq[RSF_NUM_EP][RSF_NUM_EP];

  bit ctl_seq_valid[RSF_NUM_EP][RSF_NUM_EP];

  // The design judges control cells of one peer from different planes in either order when they
  // finish less than CTL_ORDER_WINDOW cycles apart, which is the depth of a plane receive buffer.
  localparam int CTL_ORDER_WINDOW = RSF_RX_BUF_CELLS * RSF_CELL_BEATS;
  rsf_ctl_seen_t ctl_recent[RSF_NUM_EP][RSF_NUM_EP][$];
  int ctl_stale_margin[RSF_NUM_EP];
  int limit[TB_NUM_FLOWS];
  bit limit_valid[TB_NUM_FLOWS];
  int seq_next[TB_NUM_FLOWS];
  int last_pkt[TB_NUM_FLOWS];
  bit seq_valid[TB_NUM_FLOWS];
  rsf_ctl_lane_t last_req[TB_NUM_FLOWS];
  bit req_seen[TB_NUM_FLOWS];
  int resync_grants;

  // Link statistics
  longint data_cells[TB_NUM_PLANES];
  longint ctrl_cells[TB_NUM_PLANES];
  longint keepalive_cells[TB_NUM_PLANES];

  rsf_fault_rule rules[$];

  // Endpoints taken out for good; packets to them may be lost
  bit ep_dead[RSF_NUM_EP];

  // Sources a receiver filters out, so their control cells never reach the stale check
  bit src_refused[RSF_NUM_EP][RSF_NUM_EP];

  function new(rsf_tb_config settings);
    cfg = settings;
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
    if (ep_dead[p.dst]) begin
      p.may_lose = 1;
      p.loss_reason = "destination dead";
    end
    pending[rsf_flow(p.src, p.dst, p.cls)].push_back(p);
    accepted_count++;
    packets_in[p.src]++;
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

  function int outstanding_required();
    int total = 0;
    foreach (pending[f])
    foreach (pending[f][i]) if (!pending[f][i].may_lose && !pending[f][i].must_lose) total++;
    return total;
  endfunction

  function rsf_packet find_pending(int src, int dst, int cls, int pkt_no);
    int flow = rsf_flow(src, dst, cls);
    foreach (pending[flow][i]) if (pending[flow][i].pkt_no == pkt_no) return pending[flow][i];
    return null;
  endfunction

  // A credit data cell of a packet was lost in the fabric
  function void cell_lost(int src, int dst, int cls, int pkt_no, string why);
    rsf_packet p = find_pending(src, dst, cls, pkt_no);
    if (p == null || p.must_lose) return;
    p.must_lose   = 1;
    p.loss_reason = why;
    if (p.num_cells() > 1) gap_group[dst]++;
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
    ctl_stale_margin[ep] = 0;
    was_reset[ep] = 1;
    gap_group[ep] = 0;
    // Stale control, window and reassembly drops around a restart are counted but not predicted
    for (int peer = 0; peer < RSF_NUM_EP; peer++) begin
      ctl_seq_valid[ep][peer] = 0;
      ctl_recent[ep][peer].delete();
      free_mask[peer][RSF_DROP_ING_FLUSH] = 1;
      for (int r = RSF_DROP_CTL_STALE; r < RSF_NUM_DROPS; r++) free_mask[peer][r] = 1;
      for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
        forget_flow(rsf_flow(ep, peer, c));
        forget_flow(rsf_flow(peer, ep, c));
      end
    end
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

    if (src_refused[ep][peer]) return 0;
    note_ctl_order(ep, peer, h.seq, restart, plane, now);

    if (!restart && ctl_seq_valid[ep][peer]) begin
      int ahead = rsf_seq_diff(h.seq, ctl_seq[ep][peer]);
      if (ahead == 0 || ahead >= RSF_SEQ_HALF) begin
        exp_drop[ep][RSF_DROP_CTL_STALE]++;
        return 0;
      end
    end
    ctl_seq[ep][peer] = h.seq;
    ctl_seq_valid[ep][peer] = 1;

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

  function bit ctl_ahead(int seq, int tracked, bit tracked_valid);
    int ahead = rsf_seq_diff(seq, tracked);
    return !tracked_valid || (ahead != 0 && ahead < RSF_SEQ_HALF);
  endfunction

  // Close pairs from different planes whose order decides a stale verdict widen the CTL_STALE
  // margin by one each. Swapping such a pair only matters when both cells were ahead of the value
  // tracked before the earlier one, or when either is a restart announcement.
  function void note_ctl_order(int ep, int peer, int seq, bit restart, int plane, longint now);
    rsf_ctl_seen_t seen;

    while (ctl_recent[ep][peer].size() > 0 &&
           now - ctl_recent[ep][peer][0].finish >= CTL_ORDER_WINDOW)
      void'(ctl_recent[ep][peer].pop_front());

    foreach (ctl_recent[ep][peer][i]) begin
      rsf_ctl_seen_t earlier = ctl_recent[ep][peer][i];
      if (earlier.plane == plane || earlier.seq == seq) continue;
      if (restart || earlier.restart ||
          (ctl_ahead(earlier.seq, earlier.tracked, earlier.tracked_valid) &&
           ctl_ahead(seq, earlier.tracked, earlier.tracked_valid)))
        ctl_stale_margin[ep]++;
    end

    seen.finish = now;
    seen.plane = plane;
    seen.seq = seq;
    seen.restart = restart;
    seen.tracked = ctl_seq[ep][peer];
    seen.tracked_valid = ctl_seq_valid[ep][peer];
    ctl_recent[ep][peer].push_back(seen);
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
endclass
