// Unit environment of rsf_crd: stimulus, reference model of both roles and checks
class crd_env;
  virtual crd_if vif;
  int cycle;
  int errors;
  string name;

  // configuration
  int ep_id;
  int ep_count;
  bit [15:0] peer_en;
  bit [7:0] class_mode;
  int refresh;
  int quiet_len;
  int sched_part;
  int drain_rate;
  bit [31:0] quantum;
  bit [3:0] plane_active;

  // knobs
  int loss_pct;
  int lat_min;
  int lat_max;
  int ready_pct;
  int pkt_pct;
  int max_len;
  bit rob_auto;
  bit spray_auto;
  int peer_ctl_min;
  int peer_ctl_max;
  // deliver control cells no faster than the planes carry them, one per plane per cell time
  bit plane_rate;
  // take control cells as rsf_spr does while credit data fills every slot
  bit loaded_planes;
  int data_passed;
  // a plane whose transmit link died at dead_since: it takes no cell and stays active
  int dead_plane;
  int dead_since;
  bit verbose;
  // model the quiet period, in which the unit drops every cell but announcements
  bit quiet_drop;
  // cells taken for a held peer wait here in take order until the test delivers them
  bit hold_peer[RSF_NUM_EP];
  crd_flight held[$];

  crd_peer peers[RSF_NUM_EP];

  // source role of the unit, per VOQ
  int ns[RSF_NUM_VOQ];
  int ns_ring[RSF_NUM_VOQ][64];
  int src_limit[RSF_NUM_VOQ];
  bit src_synced[RSF_NUM_VOQ];
  int src_epoch[RSF_NUM_VOQ];
  int src_old_epoch[RSF_NUM_VOQ];
  int src_event[RSF_NUM_VOQ];
  int pkts[RSF_NUM_VOQ][$];
  bit in_flight[RSF_NUM_VOQ];
  bit fresh[RSF_NUM_VOQ];
  int last_pop[RSF_NUM_VOQ];
  bit [7:0] cond_hist[RSF_NUM_VOQ];
  int upd_voq[$];
  int upd_cells[$];
  int upd_head[$];
  bit upd_new[$];
  int spray_voq;
  int spray_left;
  int spray_next;
  int spray_seq;
  int rr_ptr;
  int pkts_sent;
  int elig_seen;
  bit go_auto;
  bit go_any;
  int go_cycle;
  int go_voq;
  int go_ok_count;
  int go_refused;
  int go_limit_seen[RSF_NUM_VOQ];

  // destination role of the unit, per window
  bit win_applied[RSF_NUM_WIN];
  bit win_kept[RSF_NUM_WIN];
  int win_epoch[RSF_NUM_WIN];
  int win_next[RSF_NUM_WIN];
  int win_end[RSF_NUM_WIN];
  int win_backlog[RSF_NUM_WIN];
  int win_end_old[RSF_NUM_WIN];
  int win_next_old[RSF_NUM_WIN];
  int win_backlog_old[RSF_NUM_WIN];
  int win_update[RSF_NUM_WIN];
  int win_event[RSF_NUM_WIN];
  int exp_sync_seq[RSF_NUM_WIN][$];
  int exp_sync_due[RSF_NUM_WIN][$];
  int exp_echo_epoch[RSF_NUM_WIN];
  int exp_echo_due[RSF_NUM_WIN];
  int exp_resync_epoch[RSF_NUM_WIN];
  int exp_resync_due[RSF_NUM_WIN];
  int resync_ok_epoch[RSF_NUM_WIN];
  int gc_ready_since[RSF_NUM_WIN];
  bit gc_may_block[RSF_NUM_WIN];
  bit be_excused[RSF_NUM_WIN];
  int gc_blocked_visits;
  int sync_pulses;
  int grants_seen;
  int resyncs_seen;

  // rob's copy of the window updates
  int lim_obs[RSF_NUM_WIN];
  bit syn_obs[RSF_NUM_WIN];
  int next_obs[RSF_NUM_WIN];
  // A reset, a disable or an unsync of the peer may restart a window without
  // an update, so its copy is only compared again after the next update.
  bit obs_known[RSF_NUM_WIN];

  // resequencing memory model
  int freed[RSF_NUM_WIN];
  int freed_sent[RSF_NUM_WIN];
  int rob_epoch[RSF_NUM_WIN];
  int free_ptr;
  int spray_min;
  bit fill_idle;
  int fill_voq;
  int busy_cycles;
  int spray_max;
  int last_rx;
  int rx_recent[$];
  int free_gap;
  int last_free;
  int drain;
  int drain_due[$];
  int ack_due;
  int ack_win;
  int drop_syncs;
  int win_gen[RSF_NUM_WIN];
  bit present[RSF_NUM_WIN][SEQ_MASK+1];
  int arr_due[$];
  int arr_win[$];
  int arr_seq[$];
  int arr_gen[$];
  int cells_freed;

  // control cells
  int tx_seq[RSF_NUM_EP];
  int last_take[RSF_NUM_EP];
  int last_unreached[RSF_NUM_EP];
  int last_ann[RSF_NUM_EP][RSF_NUM_PLANES];
  int takes;
  bit ready_prev;
  int pres_cycle;
  crd_flight to_dut[$];
  crd_flight to_peer[$];
  crd_flight rx_fifo[$];
  int dat_due[$];
  int dat_peer[$];
  int dat_class[$];
  int dat_seq[$];
  bit trk_valid[RSF_NUM_EP];
  int trk_seq[RSF_NUM_EP];
  int exp_stale;
  int seen_stale;
  int ann_in;
  int restart_evts;
  int late_owed[RSF_NUM_EP];
  int last_accept[RSF_NUM_EP];
  bit lost_prev[RSF_NUM_EP];
  int rx_mask_seen[RSF_NUM_EP];
  int tx_mask_seen[RSF_NUM_EP];
  bit restart_seen[RSF_NUM_EP];
  int peer_upds;

  // Mask epoch of the unit and the echoes in both directions, modelled at
  // every clock edge. A peer echoes the epoch of the newest unit cell it got,
  // and its echo is valid once it has got one since its own restart.
  int mask_epoch_model;
  bit [3:0] active_model;
  int echo_model[RSF_NUM_EP];
  bit echo_valid_model[RSF_NUM_EP];
  int echo_to_unit[RSF_NUM_EP];
  bit echo_valid_to_unit[RSF_NUM_EP];
  int rx_peer;
  bit rx_echo_valid;
  bit enable_seen;
  int rx_echo_field;
  int rx_epoch_field;
  bit upd_echoed_exp;
  bit [3:0] upd_open_exp;
  int opens_seen;
  bit tracking;
  int ecc2_seen;
  bit ecc_expected;

  // enable and quiet
  int enable_cycle;
  int quiet_end;
  bit enabled;


  function new(virtual crd_if bus, string test_name);
    vif = bus;
    name = test_name;
    cycle = 0;
    errors = 0;
    ep_id = 1;
    ep_count = 2;
    peer_en = 16'hFFFF;
    class_mode = RSF_DEF_CLASS_MODE;
    refresh = RSF_DEF_REFRESH;
    quiet_len = RSF_DEF_QUIET;
    sched_part = RSF_DEF_SCHED_PART;
    drain_rate = RSF_DEF_DRAIN_RATE;
    quantum = RSF_DEF_QUANTUM;
    plane_active = 4'hF;
    loss_pct = 0;
    lat_min = 20;
    lat_max = 200;
    ready_pct = 60;
    pkt_pct = 0;
    max_len = RSF_MAX_PKT_CELLS;
    rob_auto = 1;
    spray_auto = 1;
    peer_ctl_min = 64;
    peer_ctl_max = 300;
    plane_rate = 0;
    loaded_planes = 0;
    data_passed = 0;
    dead_plane = -1;
    dead_since = 0;
    verbose = $test$plusargs("verbose");
    quiet_drop = 0;
    for (int p = 0; p < RSF_NUM_EP; p++) begin
      peers[p] = new(this, p);
      tx_seq[p] = 0;
      hold_peer[p] = 0;
      last_take[p] = -1000;
      late_owed[p] = 0;
      last_unreached[p] = -1000;
      trk_valid[p] = 0;
      trk_seq[p] = 0;
      for (int pl = 0; pl < RSF_NUM_PLANES; pl++) last_ann[p][pl] = 0;
    end
    for (int v = 0; v < RSF_NUM_VOQ; v++) begin
      ns[v] = 0;
      src_limit[v] = 0;
      src_synced[v] = 0;
      src_epoch[v] = -1;
      src_old_epoch[v] = -1;
      src_event[v] = -1000;
      in_flight[v] = 0;
      fresh[v] = 0;
      last_pop[v] = -1000;
      cond_hist[v] = 0;
      go_limit_seen[v] = 0;
    end
    for (int w = 0; w < RSF_NUM_WIN; w++) begin
      win_applied[w] = 0;
      win_kept[w] = 0;
      win_epoch[w] = 0;
      win_next[w] = 0;
      win_end[w] = 0;
      win_backlog[w] = 0;
      win_end_old[w] = 0;
      win_next_old[w] = 0;
      win_backlog_old[w] = 0;
      win_update[w] = -1000;
      win_event[w] = -1000;
      exp_echo_due[w] = -1;
      exp_resync_due[w] = -1;
      resync_ok_epoch[w] = -1;
      gc_ready_since[w] = -1;
      gc_may_block[w] = 0;
      be_excused[w] = 0;
      freed[w] = 0;
      freed_sent[w] = 0;
      rob_epoch[w] = 0;
      lim_obs[w] = 0;
      syn_obs[w] = 0;
      next_obs[w] = 0;
      obs_known[w] = 0;
      win_gen[w] = 0;
    end
    for (int p = 0; p < RSF_NUM_EP; p++) begin
      last_accept[p] = 0;
      lost_prev[p] = 0;
      rx_mask_seen[p] = 15;
      tx_mask_seen[p] = 15;
      restart_seen[p] = 0;
      echo_model[p] = 0;
      echo_valid_model[p] = 0;
      echo_to_unit[p] = 0;
      echo_valid_to_unit[p] = 0;
    end
    mask_epoch_model = 0;
    active_model = '0;
    rx_peer = -1;
    opens_seen = 0;
    free_ptr = 0;
    spray_min = 4;
    fill_idle = 0;
    fill_voq = 0;
    busy_cycles = 0;
    spray_max = 18;
    last_rx = -1000;
    free_gap = 4;
    last_free = -1000;
    drain = 0;
    ack_due = -1;
    ack_win = 0;
    drop_syncs = 0;
    go_auto = 1;
    go_any = 0;
    go_cycle = -1000;
    go_voq = 0;
    go_ok_count = 0;
    go_refused = 0;
    peer_upds = 0;
    ecc2_seen = 0;
    ecc_expected = 0;
    spray_voq = -1;
    spray_left = 0;
    spray_next = 0;
    rr_ptr = 0;
    pkts_sent = 0;
    elig_seen = 0;
    sync_pulses = 0;
    grants_seen = 0;
    resyncs_seen = 0;
    cells_freed = 0;
    takes = 0;
    ready_prev = 0;
    pres_cycle = 0;
    exp_stale = 0;
    seen_stale = 0;
    ann_in = 0;
    restart_evts = 0;
    enabled = 0;
    enable_cycle = 0;
    quiet_end = -1;
  endfunction

  function void fail(string what);
    $display("%%Error: [%0d] %s: %s", cycle, name, what);
    errors++;
  endfunction

  function bit class_is_credit(int c);
    int mode = int'(class_mode[2*c+:2]);
    return mode == RSF_MODE_GC || mode == RSF_MODE_BE;
  endfunction

  function bit class_is_gc(int c);
    return int'(class_mode[2*c+:2]) == RSF_MODE_GC;
  endfunction

  function bit peer_enabled(int p);
    return peer_en[p] && p < ep_count && p != ep_id;
  endfunction

  function int credit_space();
    return RSF_ROB_CELLS - sched_part;
  endfunction

  function int pick_latency();
    return rand_range(lat_min, lat_max);
  endfunction

  // Control cell of a peer toward the unit
  function void to_unit(int peer, int seq, logic [RSF_CTL_BODY_W-1:0] payload);
    crd_flight f;
    if (loss_pct != 0 && $urandom_range(99) < loss_pct) return;
    f = new();
    f.due = cycle + pick_latency();
    f.peer = peer;
    f.seq = seq;
    f.payload = payload;
    f.payload[RSF_CTL_ECHO_EPOCH_LO+:RSF_EPOCH_W] = RSF_EPOCH_W'(echo_to_unit[peer]);
    f.payload[RSF_CTL_ECHO_VALID] = echo_valid_to_unit[peer];
    to_dut.push_back(f);
  endfunction

  // Exact delivery for directed cases, in call order
  function void inject(int peer, int seq, logic [RSF_CTL_BODY_W-1:0] payload);
    crd_flight f = new();
    f.due = cycle;
    f.peer = peer;
    f.seq = seq;
    f.payload = payload;
    rx_fifo.push_back(f);
  endfunction

  function void to_rob(int w, int seq);
    arr_due.push_back(cycle + pick_latency());
    arr_win.push_back(w);
    arr_seq.push_back(seq);
    arr_gen.push_back(win_gen[w]);
  endfunction

  // Cells of complete packets queued, without a head packet already started
  function int queued_cells(int v);
    int total = 0;
    foreach (pkts[v][k]) if (!(k == 0 && in_flight[v])) total += pkts[v][k];
    return total > SEQ_MASK ? SEQ_MASK : total;
  endfunction

  // VOQ update of the modeled ingress, sent one per cycle in order
  function void send_update(int v, bit head_new);
    upd_voq.push_back(v);
    upd_cells.push_back(queued_cells(v));
    upd_head.push_back(pkts[v].size() != 0 ? pkts[v][0] : 0);
    upd_new.push_back(head_new);
  endfunction

  function void add_packet(int v, int len);
    bit was_empty = pkts[v].size() == 0;
    pkts[v].push_back(len);
    if (was_empty) fresh[v] = 1;
    send_update(v, was_empty);
  endfunction

  // ---------------------------------------------------------------------------
  // Model of the unit as destination, applied in delivery order

  function void model_rx(crd_flight f);
    crd_msg m = new();
    int p = f.peer;
    m.unpack(f.payload);

    if (m.restart) begin
      trk_valid[p] = 1;
      trk_seq[p] = f.seq;
      ann_in++;
      last_accept[p] = cycle;
      rx_mask_seen[p] = 15;
      tx_mask_seen[p] = 15;
      restart_seen[p] = 1;
      note_accept(f);
      unsync_peer(p, 0);
      return;
    end
    if (quiet_drop && vif.crd_quiet) return;

    if (trk_valid[p] && !seq_ahead(f.seq, trk_seq[p])) begin
      exp_stale++;
      return;
    end
    trk_valid[p] = 1;
    trk_seq[p] = f.seq;
    last_accept[p] = cycle;
    rx_mask_seen[p] = m.rx_mask;
    tx_mask_seen[p] = m.tx_mask;
    restart_seen[p] = 0;
    note_accept(f);
    apply_lanes(p, m);
  endfunction

  // The unit takes the cell at the coming edge
  function void note_accept(crd_flight f);
    rx_peer = f.peer;
    rx_echo_valid = f.payload[RSF_CTL_ECHO_VALID];
    rx_echo_field = int'(f.payload[RSF_CTL_ECHO_EPOCH_LO+:RSF_EPOCH_W]);
    rx_epoch_field = int'(f.payload[RSF_CTL_MASK_EPOCH_LO+:RSF_EPOCH_W]);
  endfunction

  // Mask epoch, echoes and the open planes of the next peer update
  task track_epochs();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        mask_epoch_model = 0;
        active_model = '0;
        rx_peer = -1;
        foreach (echo_model[p]) echo_model[p] = 0;
        foreach (echo_valid_model[p]) echo_valid_model[p] = 0;
        enable_seen = 0;
      end else begin
        if (rx_peer >= 0) begin
          upd_echoed_exp = rx_echo_valid && rx_echo_field == mask_epoch_model;
          upd_open_exp = upd_echoed_exp ? vif.spr_plane_active & active_model : '0;
          echo_model[rx_peer] = rx_epoch_field;
          echo_valid_model[rx_peer] = 1;
          rx_peer = -1;
        end
        // The unit is disabled one edge after csr_enable falls and forgets
        // every echo at the next.
        if (!vif.csr_enable && !enable_seen) begin
          foreach (echo_model[p]) echo_model[p] = 0;
          foreach (echo_valid_model[p]) echo_valid_model[p] = 0;
        end
        enable_seen = vif.csr_enable;
        if ((vif.spr_plane_active & ~active_model) != 0) mask_epoch_model = (mask_epoch_model + 1) % 8;
        active_model = vif.spr_plane_active;
      end
    end
  endtask

  // Restart or loss of a peer: its windows and the flows toward it lose their
  // sync. After a loss a window keeps the epoch it applied.
  function void unsync_peer(int p, bit loss);
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
        int w = p * RSF_NUM_CLASSES + c;
        win_kept[w] = loss && (win_applied[w] || win_kept[w]);
        win_applied[w] = 0;
        win_event[w] = cycle;
        obs_known[w] = 0;
        exp_sync_seq[w].delete();
        exp_sync_due[w].delete();
        exp_echo_due[w] = -1;
        exp_resync_due[w] = -1;
        resync_ok_epoch[w] = -1;
        if (src_synced[w]) begin
          src_synced[w] = 0;
          src_event[w] = cycle;
          src_old_epoch[w] = -1;
          src_epoch[w] = -1;
        end
    end
  endfunction

  function void apply_lanes(int p, crd_msg m);
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      int w = p * RSF_NUM_CLASSES + c;
      if (m.req_valid[c]) begin
        if (m.req_sync[c] && (win_applied[w] ? m.req_epoch[c] != win_epoch[w] :
                              !(win_kept[w] && m.req_epoch[c] == win_epoch[w]))) begin
          win_applied[w] = 1;
          win_kept[w] = 0;
          win_epoch[w] = m.req_epoch[c];
          win_next[w] = m.req_next[c];
          win_end[w] = m.req_end[c];
          win_backlog[w] = m.req_backlog[c];
          win_end_old[w] = m.req_end[c];
          win_next_old[w] = m.req_next[c];
          win_backlog_old[w] = m.req_backlog[c];
          win_update[w] = cycle;
          exp_sync_seq[w].push_back(m.req_next[c]);
          exp_sync_due[w].push_back(cycle + sync_bound());
          exp_echo_epoch[w] = m.req_epoch[c];
          exp_echo_due[w] = cycle + 2 * refresh + 512;
          exp_resync_due[w] = -1;
        end else if (!win_applied[w] ||
                     (!m.req_sync[c] && seq_ahead(m.req_next[c], vif_limit(w)))) begin
          exp_resync_epoch[w] = m.req_epoch[c];
          resync_ok_epoch[w] = m.req_epoch[c];
          if (exp_resync_due[w] < 0) exp_resync_due[w] = cycle + 2 * refresh + 512;
        end else begin
          win_end_old[w] = win_end[w];
          win_next_old[w] = win_next[w];
          win_backlog_old[w] = win_backlog[w];
          win_next[w] = m.req_next[c];
          win_end[w] = m.req_end[c];
          win_backlog[w] = m.req_backlog[c];
          win_update[w] = cycle;
        end
      end

      // source role of the unit
      if (m.gnt_valid[c]) begin
        int v = w;
        if (m.gnt_resync[c]) begin
          // An unsynced flow with no packet in progress moves on to a new epoch as well.
          if (src_epoch[v] >= 0 && m.gnt_epoch[c] == src_epoch[v] &&
              (src_synced[v] || !(in_flight[v] || spray_voq == v))) begin
            src_synced[v] = 0;
            src_event[v] = cycle;
            src_old_epoch[v] = src_epoch[v];
            src_epoch[v] = -1;
          end
        end else if (src_epoch[v] < 0 || m.gnt_epoch[c] != src_epoch[v]) begin
        end else if (!src_synced[v]) begin
          src_synced[v] = 1;
          src_limit[v] = m.gnt_limit[c];
          src_event[v] = cycle;
        end else if (seq_ahead(m.gnt_limit[c], src_limit[v])) begin
          src_limit[v] = m.gnt_limit[c];
        end
      end
    end
  endfunction

  // rob's copy of a window's limit
  function int vif_limit(int w);
    return lim_obs[w];
  endfunction

  // head packet of a VOQ that the unit may start
  function bit go_allowed(int v);
    return class_is_credit(v % RSF_NUM_CLASSES) && src_synced[v] && quiet_end >= 0 &&
           pkts[v].size() != 0 && fresh[v] && !in_flight[v] && spray_voq != v &&
           seq_dist(ns[v], src_limit[v]) < RSF_SEQ_HALF &&
           seq_dist(ns[v], src_limit[v]) >= pkts[v][0];
  endfunction

  // ---------------------------------------------------------------------------
  // Checks on the unit outputs, once per cycle after the clock edge

  function void observe();
    bit quiet = vif.crd_quiet;
    int reserved = 0;
    bit be_grant = 0;

    if (!ecc_expected && vif.crd_chk !== '0)
      fail($sformatf("crd_chk = %b with no fault injected", vif.crd_chk));
    if (vif.crd_chk[RSF_CHK_ECC2]) ecc2_seen++;

    for (int v = 0; v < RSF_NUM_VOQ; v++) ns_ring[v][cycle%64] = ns[v];

    // quiet period
    if (enabled && cycle == enable_cycle) foreach (late_owed[p]) late_owed[p] = 2;
    if (enabled && cycle == enable_cycle + 2 && !quiet) fail("crd_quiet low right after enable");
    if (enabled && quiet_end < 0 && !quiet && cycle > enable_cycle + 1) begin
      quiet_end = cycle;
      if (cycle - enable_cycle < quiet_len - 4 || cycle - enable_cycle > quiet_len + 16)
        fail($sformatf("quiet period lasted %0d cycles, csr_quiet %0d", cycle - enable_cycle,
                       quiet_len));
    end
    if (enabled && quiet_end >= 0 && quiet) fail("crd_quiet rose again after the quiet period");

    // eligibility hints
    for (int v = 0; v < RSF_NUM_VOQ; v++) begin
      if (!vif.crd_voq_elig[v]) continue;
      elig_seen++;
      if (quiet) fail($sformatf("VOQ %0d eligible during the quiet period", v));
      if (!class_is_credit(v % RSF_NUM_CLASSES))
        fail($sformatf("VOQ %0d eligible in scheduled mode", v));
      if (cond_hist[v] == 0 && cycle - src_event[v] > SETTLE)
        fail($sformatf("VOQ %0d eligible, model: synced %0d limit %0d next_seq %0d queue %0d fresh %0d",
                       v, src_synced[v], src_limit[v], ns[v], pkts[v].size(), fresh[v]));
    end

    // packet go answers
    if (vif.crd_go_done && cycle != go_cycle + RSF_GO_LAT)
      fail($sformatf("go answer %0d cycles after the request", cycle - go_cycle));
    if (!vif.crd_go_done && cycle == go_cycle + RSF_GO_LAT) fail("go request never answered");
    if (vif.crd_go_done && vif.crd_go_ok) check_go();
    else if (vif.crd_go_done) go_refused++;

    // syncs toward rob
    if (vif.crd_sync_valid) begin
      int w = int'(vif.crd_sync_win);
      int s = int'(vif.crd_sync_seq);
      int held_cells = 0;
      if (ack_due >= 0) fail($sformatf("sync of window %0d while window %0d waits for its ack", w, ack_win));
      if (exp_sync_seq[w].size() != 0) begin
        sync_pulses++;
        if (exp_sync_seq[w][0] != s)
          fail($sformatf("window %0d synced to %0d, request carried %0d", w, s, exp_sync_seq[w][0]));
        void'(exp_sync_seq[w].pop_front());
        void'(exp_sync_due[w].pop_front());
        // A deferred sync at the limit changes none of rob's fields and needs no update.
        if (vif.crd_win_upd_valid && int'(vif.crd_win_upd_win) == w) begin
          if (!vif.crd_win_upd_synced || int'(vif.crd_win_upd_limit) != s)
            fail($sformatf("sync of window %0d to %0d with window update limit %0d synced %0d", w, s,
                           vif.crd_win_upd_limit, vif.crd_win_upd_synced));
        end else if (!(syn_obs[w] && lim_obs[w] == s && next_obs[w] == s))
          fail($sformatf("sync of window %0d without its window update", w));
      end else if (!win_applied[w]) begin
        // an unsynced window hands its reservation back to rob
        drop_syncs++;
        if (s != lim_obs[w])
          fail($sformatf("window %0d dropped at %0d, its limit is %0d", w, s, lim_obs[w]));
      end else fail($sformatf("unexpected sync of window %0d to %0d", w, s));
      if (int'(vif.crd_sync_epoch) == rob_epoch[w])
        fail($sformatf("sync of window %0d keeps rob epoch %0d", w, rob_epoch[w]));
      foreach (present[w][k]) if (present[w][k]) held_cells++;
      drain += held_cells;
      repeat (held_cells) drain_due.push_back(cycle + rand_range(5, 60));
      rob_epoch[w] = int'(vif.crd_sync_epoch);
      win_event[w] = cycle;
      win_gen[w]++;
      freed[w] = s;
      freed_sent[w] = s;
      foreach (present[w][k]) present[w][k] = 0;
      ack_due = cycle + rand_range(2, ACK_MAX);
      ack_win = w;
    end
    for (int w = 0; w < RSF_NUM_WIN; w++)
      if (exp_sync_due[w].size() != 0 && cycle > exp_sync_due[w][0]) begin
        fail($sformatf("window %0d never synced to %0d", w, exp_sync_seq[w][0]));
        void'(exp_sync_seq[w].pop_front());
        void'(exp_sync_due[w].pop_front());
      end

    // Each GC visit that may have been blocked by its window or by credit
    // space lets one BE visit go ahead of waiting GC windows.
    if (vif.probe_visit) begin
      int w = int'(vif.probe_visit_win);
      if (class_is_gc(w % RSF_NUM_CLASSES)) begin
        if (gc_may_block[w]) gc_blocked_visits++;
      end else begin
        be_excused[w] = gc_blocked_visits > 0;
        if (gc_blocked_visits > 0) gc_blocked_visits--;
      end
    end

    // window updates, as rob keeps them
    if (!vif.csr_enable) foreach (obs_known[w]) obs_known[w] = 0;
    if (vif.crd_win_upd_valid) begin
      int w = int'(vif.crd_win_upd_win);
      int lim = int'(vif.crd_win_upd_limit);
      int nxt = int'(vif.crd_win_upd_src_next);
      bit sync_now = vif.crd_sync_valid && int'(vif.crd_sync_win) == w;
      // Skip updates that go with a sync, because every sync to rob leaves with one, changed or not.
      if (obs_known[w] && !sync_now && lim == lim_obs[w] && nxt == next_obs[w] &&
          vif.crd_win_upd_synced == syn_obs[w])
        fail($sformatf("window %0d update to rob with nothing changed, limit %0d src_next %0d synced %0d", w, lim,
                       nxt, syn_obs[w]));
      obs_known[w] = 1;
      if (syn_obs[w] && vif.crd_win_upd_synced && lim != lim_obs[w] && !sync_now) begin
        int span_after = seq_dist(freed[w], lim);
        if (span_after > RSF_WINDOW)
          fail($sformatf("window %0d grant to %0d with freed %0d breaks the window", w, lim, freed[w]));
        check_grant(w, lim_obs[w], lim, reserved_now(), be_grant);
      end
      lim_obs[w] = lim;
      syn_obs[w] = vif.crd_win_upd_synced;
      next_obs[w] = nxt;
    end

    // window state
    for (int w = 0; w < RSF_NUM_WIN; w++) begin
      bit settled = cycle - win_event[w] > SETTLE && cycle - win_update[w] > LANE_SETTLE;
      if (settled && syn_obs[w] != win_applied[w] && exp_sync_seq[w].size() == 0)
        fail($sformatf("window %0d synced %0d, model %0d", w, syn_obs[w], win_applied[w]));
      if (syn_obs[w] && cycle - win_event[w] > 2) begin
        int span = seq_dist(freed[w], lim_obs[w]);
        if (span > RSF_WINDOW)
          fail($sformatf("window %0d limit %0d freed %0d breaks the window", w, lim_obs[w], freed[w]));
      end
      if (settled && syn_obs[w] && win_applied[w] && next_obs[w] != win_next[w])
        fail($sformatf("window %0d src_next %0d, last request %0d", w, next_obs[w], win_next[w]));
    end
    reserved = reserved_now();
    if (reserved + drain > credit_space())
      fail($sformatf("reserved space %0d and %0d draining cells over the credit space %0d", reserved,
                     drain, credit_space()));
    update_gc_ready(reserved, be_grant);

    // peer masks and loss
    if (vif.crd_peer_upd_valid) begin
      int p = int'(vif.crd_peer_upd_peer);
      peer_upds++;
      if (int'(vif.crd_peer_upd_rx_mask) != rx_mask_seen[p] ||
          int'(vif.crd_peer_upd_tx_mask) != tx_mask_seen[p])
        fail($sformatf("peer %0d masks %b/%b, its cell carried %b/%b", p, vif.crd_peer_upd_rx_mask,
                       vif.crd_peer_upd_tx_mask, 4'(rx_mask_seen[p]), 4'(tx_mask_seen[p])));
      if (vif.crd_peer_upd_restart != restart_seen[p])
        fail($sformatf("peer %0d update with restart %0d, its cell had %0d", p, vif.crd_peer_upd_restart,
                       restart_seen[p]));
      if (vif.crd_peer_upd_echoed != upd_echoed_exp || vif.crd_peer_upd_open != upd_open_exp)
        fail($sformatf("peer %0d update with echo match %0d and open planes %b, expected %0d and %b", p,
                       vif.crd_peer_upd_echoed, vif.crd_peer_upd_open, upd_echoed_exp, upd_open_exp));
      if (vif.crd_peer_upd_echoed) opens_seen++;
    end
    for (int p = 0; p < RSF_NUM_EP; p++) begin
      bit lost = vif.crd_peer_lost[p];
      if (lost && !peer_enabled(p)) fail($sformatf("disabled peer %0d lost", p));
      if (lost && cycle - last_accept[p] < 3 * refresh)
        fail($sformatf("peer %0d lost %0d cycles after its last control cell", p, cycle - last_accept[p]));
      if (!lost && peer_enabled(p) && quiet_end >= 0 &&
          cycle - max2(last_accept[p], quiet_end) > 6 * refresh)
        fail($sformatf("peer %0d silent for %0d cycles and not lost", p,
                       cycle - max2(last_accept[p], quiet_end)));
      if (lost && !lost_prev[p]) unsync_peer(p, 1);
      lost_prev[p] = lost;
    end

    // stale cells and restarts
    if (vif.crd_drop_evt[0]) begin
      seen_stale++;
      if (verbose) $display("[%0d] stale drop %0d, model %0d", cycle, seen_stale, exp_stale);
    end
    if (vif.crd_peer_restart_evt) restart_evts++;

    // expectations with a deadline
    for (int w = 0; w < RSF_NUM_WIN; w++) begin
      if (exp_echo_due[w] >= 0 && cycle > exp_echo_due[w]) begin
        fail($sformatf("no grant echoing epoch %0d for window %0d", exp_echo_epoch[w], w));
        exp_echo_due[w] = -1;
      end
      if (exp_resync_due[w] >= 0 && cycle > exp_resync_due[w]) begin
        fail($sformatf("no resync for window %0d", w));
        exp_resync_due[w] = -1;
      end
    end

    // cadence of control cells
    if (enabled)
      for (int p = 0; p < RSF_NUM_EP; p++) begin
        if (!peer_enabled(p)) continue;
        if (quiet_end < 0) begin
          for (int pl = 0; pl < RSF_NUM_PLANES; pl++)
            if (plane_active[pl] && pl != dead_plane &&
                cycle - max2(last_ann[p][pl], enable_cycle) > ANN_PERIOD + 96) begin
              fail($sformatf("no restart announcement to peer %0d on plane %0d for %0d cycles", p, pl,
                             cycle - max2(last_ann[p][pl], enable_cycle)));
              last_ann[p][pl] = cycle;
            end
        end else if (dead_only(p)) begin
          last_unreached[p] = cycle;
        end else if (cycle - max2(max2(last_take[p], last_unreached[p]), quiet_end) > refresh + 160)
        begin
          fail($sformatf("no control cell to peer %0d for %0d cycles", p,
                         cycle - max2(max2(last_take[p], last_unreached[p]), quiet_end)));
          last_take[p] = cycle;
        end
      end
  endfunction

  // A peer that hears only on the dead plane among the active ones cannot be
  // reached until that plane goes down
  function bit dead_only(int p);
    bit [3:0] heard = 4'(rx_mask_seen[p]) & plane_active;
    return dead_plane >= 0 && heard == (4'b1 << dead_plane);
  endfunction

  // Syncs go to rob one at a time and waiting windows are retried round robin,
  // so a sync may wait for one sync of every other window and its ack.
  function int sync_bound();
    return 32 + RSF_NUM_WIN * (ACK_MAX + 12);
  endfunction

  function int reserved_now();
    int total = 0;
    for (int w = 0; w < RSF_NUM_WIN; w++) if (syn_obs[w]) total += seq_dist(freed[w], lim_obs[w]);
    return total;
  endfunction

  // A packet start must be numbered from the flow's next_seq and fit under its limit.
  function void check_go();
    int v = go_voq;
    int seq = int'(vif.crd_go_seq);
    int len = int'(vif.crd_go_len);
    bit settled = cycle - src_event[v] > SETTLE;
    go_ok_count++;
    if (seq != ns[v]) fail($sformatf("VOQ %0d go at seq %0d, model next_seq %0d", v, seq, ns[v]));
    if (pkts[v].size() == 0) fail($sformatf("VOQ %0d go with no packet queued", v));
    else if (len != pkts[v][0])
      fail($sformatf("VOQ %0d go for %0d cells, head packet has %0d", v, len, pkts[v][0]));
    if (!fresh[v] || in_flight[v]) fail($sformatf("VOQ %0d go for a head packet already started", v));
    if (!src_synced[v] && settled) fail($sformatf("VOQ %0d go while unsynced", v));
    if (seq_dist(seq, src_limit[v]) >= RSF_SEQ_HALF || seq_dist(seq, src_limit[v]) < len)
      fail($sformatf("VOQ %0d go of cells %0d to %0d past limit %0d", v, seq, seq_add(seq, len - 1),
                     src_limit[v]));
    ns[v] = seq_add(seq, len);
    fresh[v] = 0;
    spray_voq = v;
    spray_left = len;
    spray_seq = seq;
    spray_next = cycle + rand_range(0, 3);
  endfunction

  function int max2(int a, int b);
    return a > b ? a : b;
  endfunction

  // Whether next + backlog lies beyond seq. A backlog can reach 4,095, so it
  // is compared with the signed distance from next to seq, not modulo 4,096.
  function bit queue_past(int next, int backlog, int seq);
    int d = seq_dist(next, seq);
    if (d >= RSF_SEQ_HALF) d -= SEQ_MASK + 1;
    return backlog > d;
  endfunction

  // One limit advance of a synced window, classified as completion or extra grant
  function void check_grant(int w, int old_lim, int new_lim, int reserved, ref bit be_grant);
    int delta = seq_dist(old_lim, new_lim);
    int end_now = win_end[w];
    int qend_now = seq_add(win_next[w], win_backlog[w]);
    bit recent = cycle - win_update[w] <= SETTLE;
    bit completion;
    grants_seen++;
    if (delta == 0 || delta >= RSF_SEQ_HALF) begin
      fail($sformatf("window %0d limit moved back from %0d to %0d", w, old_lim, new_lim));
      return;
    end
    if (delta % RSF_GRANT_UNIT != 0)
      fail($sformatf("window %0d grant of %0d cells is not whole units", w, delta));
    completion = seq_ahead(end_now, old_lim) || (recent && seq_ahead(win_end_old[w], old_lim));
    if (!completion) begin
      bit demand = queue_past(win_next[w], win_backlog[w], seq_add(new_lim, -RSF_GRANT_UNIT))
                || (recent && queue_past(win_next_old[w], win_backlog_old[w],
                                         seq_add(new_lim, -RSF_GRANT_UNIT)));
      if (!demand)
        fail($sformatf("window %0d extra grant %0d -> %0d without demand (queue end %0d)", w,
                       old_lim, new_lim, qend_now));
      if (credit_space() - reserved < RSF_COMPL_RESERVE)
        fail($sformatf("window %0d extra grant to %0d leaves %0d cells, under the reserve", w, new_lim,
                       credit_space() - reserved));
    end
    if (!class_is_gc(w % RSF_NUM_CLASSES) && !be_excused[w]) be_grant = 1;
    be_excused[w] = 0;
  endfunction

  // A best-effort grant while a guaranteed window has waited long with a grantable demand,
  // unless a GC visit that may have been blocked gave its visit to BE. Judged on what the
  // unit has been told: the frees sent and the draining cells.
  function void update_gc_ready(int reserved_model, bit be_grant);
    int reserved = drain;
    for (int w = 0; w < RSF_NUM_WIN; w++)
      if (syn_obs[w]) reserved += seq_dist(freed_sent[w], lim_obs[w]);
    for (int w = 0; w < RSF_NUM_WIN; w++) begin
      bit ready = 0;
      bit demand = 0;
      bit recent = cycle - win_update[w] <= SETTLE || cycle - win_event[w] <= SETTLE;
      int lim = vif_limit(w);
      if (class_is_gc(w % RSF_NUM_CLASSES) && syn_obs[w] && win_applied[w]
          && cycle - win_update[w] > SETTLE) begin
        int span = seq_dist(freed_sent[w], lim);
        if (seq_ahead(win_end[w], lim)) begin
          int add = (seq_dist(lim, win_end[w]) + 3) / 4 * 4;
          demand = 1;
          ready = span + add <= RSF_WINDOW && reserved + add + FREE_LAG <= credit_space();
        end else if (queue_past(win_next[w], win_backlog[w], lim)) begin
          demand = 1;
          ready = span + RSF_GRANT_UNIT <= RSF_WINDOW
               && credit_space() - reserved - RSF_GRANT_UNIT - FREE_LAG >= RSF_COMPL_RESERVE;
        end
      end
      gc_may_block[w] = recent || (demand && !ready);
      if (!ready) gc_ready_since[w] = -1;
      else if (gc_ready_since[w] < 0) gc_ready_since[w] = cycle;
      if (be_grant && ready && cycle - gc_ready_since[w] > 64)
        fail($sformatf("best-effort grant while guaranteed window %0d has waited %0d cycles (limit %0d freed %0d next %0d end %0d backlog %0d reserved %0d)",
                       w, cycle - gc_ready_since[w], lim, freed[w], win_next[w], win_end[w], win_backlog[w], reserved));
    end
  endfunction

  // Control cell taken from the unit
  function void check_take();
    crd_msg m = new();
    int p = int'(vif.crd_ctl_peer);
    int hold = cycle - pres_cycle;
    bit quiet = vif.crd_quiet;
    m.unpack(vif.crd_ctl_payload);
    takes++;
    if (m.mask_epoch != mask_epoch_model || m.echo_epoch != echo_model[p] ||
        m.echo_valid != echo_valid_model[p])
      fail($sformatf("control cell to peer %0d with mask epoch %0d and echo %0d valid %0d, expected %0d and %0d valid %0d",
                     p, m.mask_epoch, m.echo_epoch, m.echo_valid, mask_epoch_model, echo_model[p],
                     echo_valid_model[p]));

    if (!peer_enabled(p)) fail($sformatf("control cell to disabled peer %0d", p));
    if (vif.crd_ctl_plane_mask == 0 || (vif.crd_ctl_plane_mask & ~plane_active) != 0)
      fail($sformatf("control cell plane mask %b, active planes %b", vif.crd_ctl_plane_mask,
                     plane_active));
    if (cycle - last_take[p] < CTL_SPACING)
      fail($sformatf("control cells to peer %0d only %0d cycles apart", p, cycle - last_take[p]));
    last_take[p] = cycle;

    if (quiet || (quiet_end >= 0 && cycle - quiet_end < 8 && m.restart)) begin
      if (quiet && !m.restart) fail($sformatf("control cell to peer %0d in the quiet period is no announcement", p));
      if (m.has_content()) fail($sformatf("announcement to peer %0d carries requests or grants", p));
      for (int pl = 0; pl < RSF_NUM_PLANES; pl++)
        if (vif.crd_ctl_plane_mask[pl]) last_ann[p][pl] = cycle;
      late_owed[p] = 0;
      return;
    end

    // A peer that missed the quiet period is owed two announcements later
    if (m.restart && late_owed[p] > 0) begin
      if (m.has_content()) fail($sformatf("late announcement to peer %0d carries requests or grants", p));
      late_owed[p]--;
      return;
    end
    if (m.restart) fail($sformatf("announcement to peer %0d after the quiet period", p));

    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      int v = p * RSF_NUM_CLASSES + c;
      int w = v;
      bit settled = cycle - src_event[v] > hold + SETTLE;
      if (m.req_valid[c]) begin
        if (!class_is_credit(c)) fail($sformatf("request for VOQ %0d in scheduled mode", v));
        if (settled && m.req_sync[c] == src_synced[v])
          fail($sformatf("request for VOQ %0d has sync %0d, model synced %0d", v, m.req_sync[c],
                         src_synced[v]));
        if (m.req_sync[c] && !src_synced[v]) begin
          if (src_epoch[v] < 0) begin
            if (src_old_epoch[v] >= 0 && m.req_epoch[c] == src_old_epoch[v])
              fail($sformatf("VOQ %0d kept epoch %0d after a resync", v, m.req_epoch[c]));
            src_epoch[v] = m.req_epoch[c];
          end else if (m.req_epoch[c] != src_epoch[v])
            fail($sformatf("VOQ %0d sync epoch changed from %0d to %0d without a resync", v,
                           src_epoch[v], m.req_epoch[c]));
        end
        if (hold < 40) begin
          int oldest = ns_ring[v][(cycle-hold-16+6400)%64];
          if (seq_dist(m.req_next[c], ns[v]) > seq_dist(oldest, ns[v]))
            fail($sformatf("request for VOQ %0d next_seq %0d, unit next_seq %0d", v, m.req_next[c],
                           ns[v]));
        end
        if (seq_dist(m.req_next[c], m.req_end[c]) > RSF_MAX_PKT_CELLS)
          fail($sformatf("request for VOQ %0d pkt_end %0d too far past next_seq %0d", v,
                         m.req_end[c], m.req_next[c]));
      end
      if (m.gnt_valid[c]) begin
        if (m.gnt_resync[c]) begin
          resyncs_seen++;
          if (resync_ok_epoch[w] < 0 || m.gnt_epoch[c] != resync_ok_epoch[w])
            fail($sformatf("resync for window %0d with epoch %0d and no reason", w, m.gnt_epoch[c]));
          if (exp_resync_due[w] >= 0 && m.gnt_epoch[c] == exp_resync_epoch[w]) exp_resync_due[w] = -1;
        end else begin
          int lim = vif_limit(w);
          if (!syn_obs[w] && exp_sync_seq[w].size() == 0 && cycle - win_event[w] > hold + SETTLE)
            fail($sformatf("grant for unsynced window %0d", w));
          // a deferred sync leaves the window on its old epoch until freed catches up
          else if (cycle - win_event[w] > hold + SETTLE && exp_sync_seq[w].size() == 0
                   && m.gnt_epoch[c] != win_epoch[w])
            fail($sformatf("grant for window %0d with epoch %0d, applied %0d", w, m.gnt_epoch[c],
                           win_epoch[w]));
          if (cycle - win_event[w] > hold + SETTLE && seq_dist(m.gnt_limit[c], lim) > 2 * RSF_WINDOW)
            fail($sformatf("grant for window %0d carries limit %0d, window limit %0d", w,
                           m.gnt_limit[c], lim));
          if (exp_echo_due[w] >= 0 && m.gnt_epoch[c] == exp_echo_epoch[w]) exp_echo_due[w] = -1;
        end
      end
    end
  endfunction

  // Under full credit load a control cell goes in the slot of a plane it may
  // use once data has passed it in seven such slots, or at once when it pays
  // an owed refresh. Plane p decides its slot at phase 4p of every 18 cycles.
  // Announcements are taken as usual, because no data is sent in the quiet
  // period and the announcement checks assume the usual rate.
  function bit take_now();
    bit slot = 0;
    bit [3:0] live = plane_active;
    if (dead_plane >= 0) live[dead_plane] = 0;
    if (dead_plane >= 0 && (vif.crd_ctl_plane_mask & live) == 0) return 0;
    if (!loaded_planes || vif.crd_quiet) return $urandom_range(99) < ready_pct;
    for (int p = 0; p < RSF_NUM_PLANES; p++)
      if (vif.crd_ctl_plane_mask[p] && live[p] && cycle % RSF_CELL_BEATS == 4 * p) slot = 1;
    if (!slot) return 0;
    if (vif.crd_ctl_refresh || data_passed == 7) return 1;
    data_passed++;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus, decided after the checks of a cycle

  function void drive();
    // random packets of the host
    for (int v = 0; v < RSF_NUM_VOQ; v++)
      if (pkt_pct != 0 && class_is_credit(v % RSF_NUM_CLASSES) && peer_enabled(v / RSF_NUM_CLASSES)
          && pkts[v].size() < 6 && $urandom_range(9999) < pkt_pct)
        add_packet(v, rand_range(1, max_len));

    // VOQ update stream, one per cycle
    vif.ing_voq_upd_valid = 0;
    if (upd_voq.size() != 0) begin
      vif.ing_voq_upd_valid = 1;
      vif.ing_voq_upd_voq = RSF_VOQ_W'(upd_voq.pop_front());
      vif.ing_voq_upd_cells = RSF_VOQ_CNT_W'(upd_cells.pop_front());
      vif.ing_voq_upd_head_len = RSF_SIZE_W'(upd_head.pop_front());
      vif.ing_voq_upd_head_sched = 0;
      vif.ing_voq_upd_head_new = upd_new.pop_front();
    end
    for (int v = 0; v < RSF_NUM_VOQ; v++) vif.ing_voq_nonempty[v] = pkts[v].size() != 0;

    // control cells toward the unit, one per cycle
    for (int k = to_dut.size() - 1; k >= 0; k--)
      if (to_dut[k].due <= cycle) begin
        rx_fifo.push_back(to_dut[k]);
        to_dut.delete(k);
      end
    vif.spr_ctl_rx_valid = 0;
    if (rx_fifo.size() != 0 && (plane_rate ? (rx_recent.size() < RSF_NUM_PLANES ||
                                              cycle - rx_recent[0] >= RSF_CELL_BEATS)
                                           : cycle - last_rx >= RX_SPACING)) begin
      crd_flight f = rx_fifo.pop_front();
      last_rx = cycle;
      rx_recent.push_back(cycle);
      if (rx_recent.size() > RSF_NUM_PLANES) void'(rx_recent.pop_front());
      vif.spr_ctl_rx_valid = 1;
      vif.spr_ctl_rx_src = RSF_EP_W'(f.peer);
      vif.spr_ctl_rx_seq = RSF_SEQ_W'(f.seq);
      vif.spr_ctl_rx_payload = f.payload;
      if (verbose) $display("[%0d] rx from %0d seq %0d restart %0d", cycle, f.peer, f.seq, f.payload[RSF_CTL_RESTART]);
      model_rx(f);
    end

    // eligibility the unit may show next
    for (int v = 0; v < RSF_NUM_VOQ; v++) cond_hist[v] = {cond_hist[v][6:0], go_allowed(v)};

    // taking control cells
    vif.spr_tx_credit_wait = '0;
    if (dead_plane >= 0 && cycle - dead_since >= CREDIT_WAIT) vif.spr_tx_credit_wait[dead_plane] = 1;
    vif.spr_ctl_ready = 0;
    if (!vif.crd_ctl_valid) data_passed = 0;
    if (vif.crd_ctl_valid && !ready_prev && take_now()) begin
      crd_flight f = new();
      data_passed = 0;
      check_take();
      vif.spr_ctl_ready = 1;
      f.peer = int'(vif.crd_ctl_peer);
      f.seq = tx_seq[f.peer];
      f.payload = vif.crd_ctl_payload;
      f.due = cycle + pick_latency();
      tx_seq[f.peer] = seq_add(tx_seq[f.peer], 1);
      if (hold_peer[f.peer]) begin
        f.due = cycle;
        held.push_back(f);
      end else if (loss_pct == 0 || $urandom_range(99) >= loss_pct) to_peer.push_back(f);
    end
    if (!vif.crd_ctl_valid || ready_prev || vif.spr_ctl_ready) pres_cycle = cycle + 1;
    ready_prev = vif.spr_ctl_ready;

    // deliveries to peers
    for (int k = to_peer.size() - 1; k >= 0; k--)
      if (to_peer[k].due <= cycle) begin
        peers[to_peer[k].peer].receive(to_peer[k].seq, to_peer[k].payload);
        echo_to_unit[to_peer[k].peer] = int'(to_peer[k].payload[RSF_CTL_MASK_EPOCH_LO+:RSF_EPOCH_W]);
        echo_valid_to_unit[to_peer[k].peer] = 1;
        to_peer.delete(k);
      end
    for (int k = dat_due.size() - 1; k >= 0; k--)
      if (dat_due[k] <= cycle) begin
        peers[dat_peer[k]].data_cell(dat_class[k], dat_seq[k]);
        dat_due.delete(k);
        dat_peer.delete(k);
        dat_class.delete(k);
        dat_seq.delete(k);
      end
    for (int p = 0; p < RSF_NUM_EP; p++) if (peer_enabled(p)) peers[p].step(cycle);

    // packet starts and the cells of the packet in progress
    vif.spr_go_valid = 0;
    if (go_auto) go_step();
    spray_step();

    // resequencing memory
    for (int k = arr_due.size() - 1; k >= 0; k--)
      if (arr_due[k] <= cycle) begin
        int w = arr_win[k];
        if (arr_gen[k] == win_gen[w] && syn_obs[w]) begin
          if (seq_dist(freed[w], arr_seq[k]) >= seq_dist(freed[w], lim_obs[w]))
            fail($sformatf("granted cell %0d of window %0d outside freed %0d limit %0d", arr_seq[k], w,
                           freed[w], lim_obs[w]));
          else present[w][arr_seq[k]] = 1;
        end
        arr_due.delete(k);
        arr_win.delete(k);
        arr_seq.delete(k);
        arr_gen.delete(k);
      end
    if (rob_auto)
      for (int w = 0; w < RSF_NUM_WIN; w++)
        if (present[w][freed[w]] && $urandom_range(2) == 0) begin
          present[w][freed[w]] = 0;
          freed[w] = seq_add(freed[w], 1);
          cells_freed++;
        end

    // frees, one window per cycle, and the answer to a sync
    vif.rob_free_valid = 0;
    for (int k = 0; k < RSF_NUM_WIN && cycle - last_free >= free_gap; k++) begin
      int w = (free_ptr + k) % RSF_NUM_WIN;
      if (freed[w] != freed_sent[w]) begin
        vif.rob_free_valid = 1;
        vif.rob_free_win = RSF_WIN_W'(w);
        vif.rob_free_seq = RSF_SEQ_W'(freed[w]);
        vif.rob_free_epoch = RSF_EPOCH_W'(rob_epoch[w]);
        freed_sent[w] = freed[w];
        free_ptr = (w + 1) % RSF_NUM_WIN;
        last_free = cycle;
        break;
      end
    end
    vif.rob_sync_ack_valid = 0;
    if (ack_due >= 0 && cycle >= ack_due) begin
      vif.rob_sync_ack_valid = 1;
      vif.rob_sync_ack_win = RSF_WIN_W'(ack_win);
      ack_due = -1;
    end
    for (int k = drain_due.size() - 1; k >= 0; k--)
      if (drain_due[k] <= cycle) begin
        drain--;
        drain_due.delete(k);
      end
    vif.rob_drain_cells = RSF_HELD_W'(drain);
    vif.sm_tv_req = (cycle % 512) == 100;

    // A cycle without any request gets one that repeats what the unit
    // already knows, a VOQ update or a free in turn, which it must take as
    // no change.
    if (fill_idle && !(vif.ing_voq_upd_valid || vif.spr_go_valid || vif.rob_free_valid ||
                       vif.spr_ctl_rx_valid || vif.rob_sync_ack_valid)) begin
      int v = fill_voq;
      fill_voq = (fill_voq + 1) % RSF_NUM_VOQ;
      if (fill_voq % 2 == 0) begin
        vif.ing_voq_upd_valid = 1;
        vif.ing_voq_upd_voq = RSF_VOQ_W'(v);
        vif.ing_voq_upd_cells = RSF_VOQ_CNT_W'(queued_cells(v));
        vif.ing_voq_upd_head_len = RSF_SIZE_W'(pkts[v].size() != 0 ? pkts[v][0] : 0);
        vif.ing_voq_upd_head_new = 0;
      end else begin
        vif.rob_free_valid = 1;
        vif.rob_free_win = RSF_WIN_W'(v);
        vif.rob_free_seq = RSF_SEQ_W'(freed_sent[v]);
        vif.rob_free_epoch = RSF_EPOCH_W'(rob_epoch[v]);
      end
    end
    if (vif.ing_voq_upd_valid || vif.spr_go_valid || vif.rob_free_valid || vif.spr_ctl_rx_valid ||
        vif.rob_sync_ack_valid)
      busy_cycles++;
  endfunction

  // One go outstanding at a time, on a hinted VOQ or, with go_any, on any VOQ with a packet
  function void go_step();
    if (spray_voq >= 0 || cycle - go_cycle <= RSF_GO_LAT || vif.crd_quiet) return;
    for (int tier = 0; tier < 2; tier++)
      for (int k = 0; k < RSF_NUM_VOQ; k++) begin
        int v = (rr_ptr + k) % RSF_NUM_VOQ;
        if ((vif.crd_voq_elig[v] || go_any) && class_is_gc(v % RSF_NUM_CLASSES) == (tier == 0)
            && pkts[v].size() != 0 && !in_flight[v]) begin
          issue_go(v);
          return;
        end
      end
  endfunction

  function void issue_go(int v);
    vif.spr_go_valid = 1;
    vif.spr_go_voq = RSF_VOQ_W'(v);
    go_cycle = cycle;
    go_voq = v;
    rr_ptr = (v + 1) % RSF_NUM_VOQ;
  endfunction

  function void spray_step();
    int v = spray_voq;
    if (v < 0 || cycle < spray_next) return;
    dat_due.push_back(cycle + pick_latency());
    dat_peer.push_back(v / RSF_NUM_CLASSES);
    dat_class.push_back(v % RSF_NUM_CLASSES);
    dat_seq.push_back(spray_seq);
    spray_seq = seq_add(spray_seq, 1);
    last_pop[v] = cycle;
    if (!in_flight[v]) begin
      in_flight[v] = 1;
      send_update(v, 0);
    end
    spray_left--;
    spray_next = cycle + rand_range(spray_min, spray_max);
    if (spray_left == 0) begin
      void'(pkts[v].pop_front());
      in_flight[v] = 0;
      if (pkts[v].size() != 0) fresh[v] = 1;
      send_update(v, pkts[v].size() != 0);
      spray_voq = -1;
      pkts_sent++;
    end
  endfunction

  // ---------------------------------------------------------------------------

  task reset_and_enable(int idle);
    vif.rst_n = 0;
    foreach (obs_known[w]) obs_known[w] = 0;
    vif.csr_enable = 0;
    if (!tracking) begin
      tracking = 1;
      fork
        track_epochs();
      join_none
    end
    vif.csr_ep_id = RSF_EP_W'(ep_id);
    vif.csr_ep_count = RSF_EPCNT_W'(ep_count);
    vif.csr_peer_en = peer_en;
    vif.csr_class_mode = class_mode;
    vif.csr_refresh = RSF_TMO_W'(refresh);
    vif.csr_quiet = RSF_TMO_W'(quiet_len);
    vif.csr_quantum = quantum;
    vif.csr_drain_rate = RSF_TMO_W'(drain_rate);
    vif.csr_sched_part = RSF_PART_W'(sched_part);
    vif.ing_voq_upd_valid = 0;
    vif.ing_voq_upd_voq = '0;
    vif.ing_voq_upd_cells = '0;
    vif.ing_voq_upd_head_len = '0;
    vif.ing_voq_upd_head_sched = 0;
    vif.ing_voq_upd_head_new = 0;
    vif.ing_voq_upd_next_len = '0;
    vif.ing_voq_upd_flush_sop = 0;
    vif.ing_voq_nonempty = '0;
    vif.ing_voq_sched = '0;
    vif.spr_go_valid = 0;
    vif.spr_go_voq = '0;
    vif.spr_ctl_ready = 0;
    vif.spr_ctl_rx_valid = 0;
    vif.spr_ctl_rx_src = '0;
    vif.spr_ctl_rx_seq = '0;
    vif.spr_ctl_rx_payload = '0;
    vif.spr_plane_active = plane_active;
    vif.spr_plane_rx_mask = plane_active;
    vif.spr_tx_credit_wait = '0;
    vif.rob_sync_ack_valid = 0;
    vif.rob_sync_ack_win = '0;
    vif.rob_free_valid = 0;
    vif.rob_free_win = '0;
    vif.rob_free_seq = '0;
    vif.rob_free_epoch = '0;
    vif.rob_drain_cells = '0;
    vif.sm_kill = 0;
    vif.sm_latent = 0;
    vif.sm_tv_req = 0;
    repeat (5) @(negedge vif.clk);
    vif.rst_n = 1;
    repeat (idle) begin
      @(negedge vif.clk);
      cycle++;
      if (vif.crd_ctl_valid) fail("control cell while disabled");
      if (vif.crd_voq_elig != 0) fail("eligible VOQ while disabled");
    end
    vif.csr_enable = 1;
    enabled = 1;
    enable_cycle = cycle + 1;
    for (int p = 0; p < RSF_NUM_EP; p++) begin
      peers[p].restart(cycle, 0);
      peers[p].pkt_pct = pkt_pct / 10;
      peers[p].max_len = max_len;
      // peers leave their own quiet period after the unit so that none of their requests lands in its quiet period
      peers[p].quiet_until = cycle + quiet_len + rand_range(230, 400);
    end
  endtask

  // Disable with no control cell offered, so none of the old life is taken
  // after it. Every flow and window loses its sync, and the scan reaches
  // window w about w cycles after the disable.
  task disable_unit();
    for (int n = 0; n < 1000 && vif.crd_ctl_valid; n++) run(1);
    vif.csr_enable = 0;
    enabled = 0;
    for (int v = 0; v < RSF_NUM_VOQ; v++) begin
      src_synced[v] = 0;
      src_epoch[v] = -1;
      src_old_epoch[v] = -1;
      src_event[v] = cycle;
    end
    for (int w = 0; w < RSF_NUM_WIN; w++) begin
      win_applied[w] = 0;
      win_kept[w] = 0;
      win_event[w] = cycle + w + 4;
      exp_sync_seq[w].delete();
      exp_sync_due[w].delete();
      exp_echo_due[w] = -1;
      exp_resync_due[w] = -1;
      resync_ok_epoch[w] = -1;
    end
  endtask

  function void enable_unit();
    vif.csr_enable = 1;
    enabled = 1;
    enable_cycle = cycle + 1;
    quiet_end = -1;
  endfunction

  task run(int cycles);
    repeat (cycles) begin
      @(negedge vif.clk);
      cycle++;
      observe();
      drive();
    end
  endtask

  function void final_checks();
    if (seen_stale != exp_stale)
      fail($sformatf("stale control cell drops %0d, expected %0d", seen_stale, exp_stale));
    if (ann_in != 0 && restart_evts == 0) fail("peer restart announcements never reported");
    if (takes != 0 && peer_upds == 0) fail("no peer mask update for any accepted control cell");
    $display("%s: %0d control cells taken, %0d sync pulses, %0d drop syncs, %0d grants, %0d resyncs, %0d goes (%0d refused), %0d packets sent, %0d cells freed, %0d stale drops",
             name, takes, sync_pulses, drop_syncs, grants_seen, resyncs_seen, go_ok_count, go_refused,
             pkts_sent, cells_freed, seen_stale);
  endfunction

  function void finish();
    final_checks();
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
  endfunction
endclass
