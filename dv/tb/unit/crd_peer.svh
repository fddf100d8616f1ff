// A modeled peer endpoint, source toward the unit and destination of its flows
typedef class crd_env;

class crd_peer;
  crd_env env;
  int id;
  bit auto_ctl;
  // receive mask carried by this peer's control cells
  int rx_mask;

  // life cycle
  int silent_until;
  int quiet_until;
  int next_ann;
  int next_ctl;
  int last_ctl;
  int tx_seq;
  bit trk_valid;
  int trk_seq;

  // destination role, windows of the unit's flows
  bit w_synced [RSF_NUM_CLASSES];
  int w_epoch  [RSF_NUM_CLASSES];
  int w_limit  [RSF_NUM_CLASSES];
  int w_freed  [RSF_NUM_CLASSES];
  int w_next   [RSF_NUM_CLASSES];
  int w_end    [RSF_NUM_CLASSES];
  int w_backlog[RSF_NUM_CLASSES];
  bit w_resync [RSF_NUM_CLASSES];
  int w_resync_epoch[RSF_NUM_CLASSES];
  bit w_urgent [RSF_NUM_CLASSES];
  bit w_present[RSF_NUM_CLASSES][SEQ_MASK+1];

  // source role, flows toward the unit
  bit s_synced[RSF_NUM_CLASSES];
  int s_epoch [RSF_NUM_CLASSES];
  int s_next  [RSF_NUM_CLASSES];
  int s_limit [RSF_NUM_CLASSES];
  int s_remain[RSF_NUM_CLASSES];
  int s_pkts  [RSF_NUM_CLASSES][$];
  int s_next_cell;
  int pkt_pct;
  int max_len;
  int cells_sent;
  int cells_received;

  function new(crd_env owner, int index);
    env = owner;
    id = index;
    auto_ctl = 1;
    rx_mask = 15;
    pkt_pct = 0;
    max_len = RSF_MAX_PKT_CELLS;
    cells_sent = 0;
    cells_received = 0;
    restart(0, 0);
  endfunction

  // Reset of this peer, silent first so that nothing of its old life is left in flight
  function void restart(int now, int silent);
    silent_until = now + silent;
    env.echo_to_unit[id] = 0;
    env.echo_valid_to_unit[id] = 0;
    quiet_until = silent_until + rand_range(600, 900);
    next_ann = silent_until;
    next_ctl = quiet_until;
    last_ctl = -1000;
    tx_seq = 0;
    trk_valid = 0;
    trk_seq = 0;
    s_next_cell = 0;
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      w_synced[c] = 0;
      w_resync[c] = 0;
      w_urgent[c] = 0;
      w_epoch[c] = 0;
      w_limit[c] = 0;
      w_freed[c] = 0;
      w_next[c] = 0;
      w_end[c] = 0;
      w_backlog[c] = 0;
      s_synced[c] = 0;
      s_epoch[c] = int'($urandom_range(EPOCH_MASK));
      s_next[c] = int'($urandom_range(SEQ_MASK));
      s_limit[c] = 0;
      s_remain[c] = 0;
      s_pkts[c].delete();
    end
  endfunction

  function bit quiet(int now);
    return now < quiet_until;
  endfunction

  function void src_unsync(int c);
    s_synced[c] = 0;
    s_epoch[c] = (s_epoch[c] + 1) & EPOCH_MASK;
  endfunction

  // Control cell from the unit
  function void receive(int seq, logic [RSF_CTL_BODY_W-1:0] payload);
    crd_msg m = new();
    m.unpack(payload);
    if (m.restart) begin
      trk_valid = 1;
      trk_seq = seq;
      for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
        w_synced[c] = 0;
        w_resync[c] = 0;
        if (s_synced[c]) src_unsync(c);
      end
      return;
    end
    if (trk_valid && !seq_ahead(seq, trk_seq)) return;
    trk_valid = 1;
    trk_seq = seq;
    if (quiet(env.cycle)) return;

    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      if (m.req_valid[c]) begin
        if (m.req_sync[c] && (!w_synced[c] || m.req_epoch[c] != w_epoch[c])) begin
          w_synced[c] = 1;
          w_epoch[c] = m.req_epoch[c];
          w_limit[c] = m.req_next[c];
          w_freed[c] = m.req_next[c];
          w_next[c] = m.req_next[c];
          w_end[c] = m.req_end[c];
          w_backlog[c] = m.req_backlog[c];
          w_resync[c] = 0;
          w_urgent[c] = 1;
          foreach (w_present[c][k]) w_present[c][k] = 0;
        end else if (!w_synced[c]) begin
          w_resync[c] = 1;
          w_resync_epoch[c] = m.req_epoch[c];
          w_urgent[c] = 1;
        end else if (!m.req_sync[c] && seq_ahead(m.req_next[c], w_limit[c])) begin
          w_resync[c] = 1;
          w_resync_epoch[c] = m.req_epoch[c];
          w_urgent[c] = 1;
        end else begin
          w_next[c] = m.req_next[c];
          w_end[c] = m.req_end[c];
          w_backlog[c] = m.req_backlog[c];
        end
      end

      if (m.gnt_valid[c]) begin
        if (m.gnt_resync[c]) begin
          if (m.gnt_epoch[c] == s_epoch[c] && (s_synced[c] || s_remain[c] == 0)) src_unsync(c);
        end else if (m.gnt_epoch[c] != s_epoch[c]) begin
        end else if (!s_synced[c]) begin
          s_synced[c] = 1;
          s_limit[c] = m.gnt_limit[c];
        end else if (seq_ahead(m.gnt_limit[c], s_limit[c])) begin
          s_limit[c] = m.gnt_limit[c];
        end
      end
    end
  endfunction

  // Data cell of the unit's flow arriving here
  function void data_cell(int c, int seq);
    if (!w_synced[c] || !auto_ctl) return;
    if (seq_dist(w_freed[c], seq) >= seq_dist(w_freed[c], w_limit[c])) begin
      env.fail($sformatf("cell %0d of flow to peer %0d class %0d is beyond the granted limit %0d",
                         seq, id, c, w_limit[c]));
      return;
    end
    w_present[c][seq] = 1;
    cells_received++;
  endfunction

  // Grants of the modeled destination, completion first and then 4-cell units
  function void update_grants(int c);
    int target;
    int queue_end;
    if (!w_synced[c]) return;
    if (seq_ahead(w_end[c], w_limit[c])) begin
      target = seq_add(w_limit[c], (seq_dist(w_limit[c], w_end[c]) + 3) / 4 * 4);
      if (seq_dist(w_freed[c], target) <= RSF_WINDOW) w_limit[c] = target;
    end
    queue_end = seq_add(w_next[c], w_backlog[c]);
    for (int unit = 0; unit < 4; unit++)
      if (seq_ahead(queue_end, w_limit[c]) && seq_dist(w_freed[c], w_limit[c]) + 4 <= RSF_WINDOW)
        w_limit[c] = seq_add(w_limit[c], 4);
  endfunction

  function crd_msg build(int now);
    crd_msg m = new();
    m.rx_mask = rx_mask;
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      bit credit = env.class_is_credit(c);
      int head = s_pkts[c].size() != 0 ? s_pkts[c][0] : 0;
      int backlog = s_remain[c];
      foreach (s_pkts[c][k]) backlog += s_pkts[c][k];
      if (backlog > SEQ_MASK) backlog = SEQ_MASK;
      if (credit && (s_synced[c] || s_remain[c] == 0)) begin
        m.req_valid[c] = 1;
        m.req_sync[c] = !s_synced[c];
        m.req_epoch[c] = s_epoch[c];
        m.req_next[c] = s_next[c];
        m.req_backlog[c] = backlog;
        m.req_end[c] = seq_add(s_next[c], s_remain[c] != 0 ? s_remain[c] : head);
      end
      if (w_resync[c]) begin
        m.gnt_valid[c] = 1;
        m.gnt_resync[c] = 1;
        m.gnt_epoch[c] = w_resync_epoch[c];
        w_resync[c] = 0;
      end else if (w_synced[c]) begin
        update_grants(c);
        m.gnt_valid[c] = 1;
        m.gnt_epoch[c] = w_epoch[c];
        m.gnt_limit[c] = w_limit[c];
      end
      w_urgent[c] = 0;
    end
    return m;
  endfunction

  function void send(crd_msg m);
    env.to_unit(id, tx_seq, m.pack());
    tx_seq = seq_add(tx_seq, 1);
    last_ctl = env.cycle;
  endfunction

  function void step(int now);
    bit urgent = 0;
    if (now < silent_until) return;

    // announcements while quiet
    if (quiet(now)) begin
      if (auto_ctl && now >= next_ann && now < quiet_until - ANN_PERIOD) begin
        crd_msg m = new();
        m.restart = 1;
        send(m);
        next_ann = now + ANN_PERIOD;
      end
      return;
    end

    // new packets
    for (int c = 0; c < RSF_NUM_CLASSES; c++)
      if (env.class_is_credit(c) && s_pkts[c].size() < 8 && $urandom_range(999) < pkt_pct)
        s_pkts[c].push_back(rand_range(1, max_len));

    // freeing of the unit's cells
    for (int c = 0; c < RSF_NUM_CLASSES; c++)
      if (w_synced[c] && w_present[c][w_freed[c]] && $urandom_range(1) == 0) begin
        w_present[c][w_freed[c]] = 0;
        w_freed[c] = seq_add(w_freed[c], 1);
      end

    // control cells
    for (int c = 0; c < RSF_NUM_CLASSES; c++) urgent |= w_urgent[c];
    if (auto_ctl && (now >= next_ctl || (urgent && now - last_ctl >= CTL_SPACING))) begin
      send(build(now));
      next_ctl = now + rand_range(env.peer_ctl_min, env.peer_ctl_max);
    end

    // data toward the unit, one cell every few cycles
    if (now >= s_next_cell) begin
      for (int k = 0; k < RSF_NUM_CLASSES; k++) begin
        int c = (k + now) % RSF_NUM_CLASSES;
        if (s_remain[c] == 0 && s_synced[c] && s_pkts[c].size() != 0
            && seq_dist(s_next[c], s_limit[c]) >= s_pkts[c][0]
            && seq_ahead(s_limit[c], s_next[c]))
          s_remain[c] = s_pkts[c].pop_front();
        if (s_remain[c] != 0) begin
          env.to_rob(id * RSF_NUM_CLASSES + c, s_next[c]);
          s_next[c] = seq_add(s_next[c], 1);
          s_remain[c]--;
          cells_sent++;
          s_next_cell = now + rand_range(4, 12);
          break;
        end
      end
    end
  endfunction
endclass
