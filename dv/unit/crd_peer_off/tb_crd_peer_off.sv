// rsf_crd with one peer taken out of the enabled set and put back, by PEER_EN and by EP_COUNT
module tb_crd_peer_off;
  import crd_tb_pkg::*;

  localparam int K = 3;
  localparam int REFRESH = 512;
  localparam int TICK = REFRESH - 63;
  localparam int LOSS_TICKS = 6;
  localparam int PKTS = 6;
  localparam int DRAIN_LIMIT = 9000;
  localparam int SYNC_CLASS = 1;

  `include "crd_bench.svh"
  `include "unit_end.svh"

  crd_env env;

  // peer K as the unit sees it
  bit k_on;
  int off_cycle;
  int on_cycle;
  int charged_left;
  bit first_pending;
  bit lost_flagged;
  bit win_before[RSF_NUM_CLASSES];

  // flows toward K after the enable
  bit gate[RSF_NUM_CLASSES];
  bit sync_seen[RSF_NUM_CLASSES];
  int sync_epoch[RSF_NUM_CLASSES];
  bit answered[RSF_NUM_CLASSES];
  bit req_flagged[RSF_NUM_CLASSES];
  bit last_sync[RSF_NUM_CLASSES];
  int sync_takes[RSF_NUM_CLASSES];
  int req_epoch[RSF_NUM_CLASSES];

  // cells of one case
  int received_start;
  int only;
  int loaded;
  int flushed;

  function automatic int voq(int c);
    return K * RSF_NUM_CLASSES + c;
  endfunction

  function automatic bit busy_toward_k();
    if (env.spray_voq >= 0 && env.spray_voq / RSF_NUM_CLASSES == K) return 1;
    for (int c = 0; c < RSF_NUM_CLASSES; c++) if (env.pkts[voq(c)].size() != 0) return 1;
    return 0;
  endfunction

  // Control cell taken for K in this cycle
  function automatic void take_k();
    crd_msg m = new();
    m.unpack(bus.crd_ctl_payload);
    if (!k_on) begin
      env.fail($sformatf("control cell to peer %0d taken %0d cycles after it left the enabled set", K,
                         env.cycle - off_cycle));
      return;
    end
    if (m.restart) return;

    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      if (m.req_valid[c]) begin
        last_sync[c] = m.req_sync[c];
        req_epoch[c] = m.req_epoch[c];
      end
      if (m.req_valid[c] && m.req_sync[c]) begin
        sync_takes[c]++;
        if (gate[c] && (!sync_seen[c] || sync_epoch[c] != m.req_epoch[c])) answered[c] = 0;
        sync_seen[c] = 1;
        sync_epoch[c] = m.req_epoch[c];
      end
    end

    // sync requests in the first cell after a long absence
    if (first_pending) begin
      first_pending = 0;
      for (int c = 0; c < RSF_NUM_CLASSES; c++)
        if (env.pkts[voq(c)].size() != 0 && !(m.req_valid[c] && m.req_sync[c]))
          env.fail($sformatf("first control cell to peer %0d after the enable, VOQ %0d with %0d packets has request valid %0d sync %0d",
                             K, voq(c), env.pkts[voq(c)].size(), m.req_valid[c], m.req_sync[c]));
    end

    for (int c = 0; c < RSF_NUM_CLASSES; c++)
      if (gate[c] && !answered[c] && !req_flagged[c] && env.cycle - off_cycle > SETTLE &&
          m.req_valid[c] && !m.req_sync[c]) begin
        env.fail($sformatf("VOQ %0d sends a normal request to peer %0d before a grant answered its sync",
                           voq(c), K));
        req_flagged[c] = 1;
      end
  endfunction

  // Control cell of K that the unit takes in this cycle
  function automatic void rx_k();
    crd_msg m = new();
    m.unpack(bus.spr_ctl_rx_payload);
    if (m.restart) return;
    for (int c = 0; c < RSF_NUM_CLASSES; c++)
      if (gate[c] && sync_seen[c] && m.gnt_valid[c] && !m.gnt_resync[c] &&
          m.gnt_epoch[c] == sync_epoch[c]) begin
        answered[c] = 1;
        gate[c] = 0;
      end
  endfunction

  function automatic void watch();
    // packet starts toward K
    if (bus.crd_go_done && bus.crd_go_ok && env.go_voq / RSF_NUM_CLASSES == K) begin
      int c = env.go_voq % RSF_NUM_CLASSES;
      // The go pipeline may have taken a request before the change reached
      // it, so one answer shortly after is the packet already charged.
      if (off_cycle >= 0 && env.cycle - off_cycle <= SETTLE && charged_left > 0) charged_left--;
      else if (!k_on)
        env.fail($sformatf("go for VOQ %0d %0d cycles after peer %0d left the enabled set", env.go_voq,
                           env.cycle - off_cycle, K));
      else if (gate[c])
        env.fail($sformatf("go for VOQ %0d %0d cycles after the enable, its sync seen %0d epoch %0d not answered",
                           env.go_voq, env.cycle - on_cycle, sync_seen[c], sync_epoch[c]));
    end

    if (bus.spr_ctl_ready && int'(bus.crd_ctl_peer) == K) take_k();
    if (bus.spr_ctl_rx_valid && int'(bus.spr_ctl_rx_src) == K && env.last_accept[K] == env.cycle) rx_k();

    // windows of K toward us stay as they are
    if (!k_on && bus.crd_sync_valid && int'(bus.crd_sync_win) / RSF_NUM_CLASSES == K)
      env.fail($sformatf("sync of window %0d to rob while peer %0d is out of the enabled set",
                         bus.crd_sync_win, K));

    if (bus.crd_peer_lost[K] && !lost_flagged && (!k_on || env.cycle - on_cycle <= LOSS_TICKS * TICK)) begin
      env.fail($sformatf("peer %0d counted lost, enabled %0d, %0d cycles after the enable", K, k_on,
                         k_on ? env.cycle - on_cycle : -1));
      lost_flagged = 1;
    end
  endfunction

  task automatic step();
    env.run(1);
    watch();
  endtask

  task automatic run_steps(int cycles);
    repeat (cycles) step();
  endtask

  // A moment to take K out: no cell of K entering the unit, no go waiting
  // for its answer, and a cell to K just taken. Control cells to one peer
  // are 32 cycles apart, so none for K is being built at the change.
  task automatic wait_moment(bit need_progress);
    for (int n = 0; n < 8000; n++) begin
      step();
      if (env.cycle - env.last_take[K] > 8) continue;
      if (bus.spr_ctl_rx_valid && int'(bus.spr_ctl_rx_src) == K) continue;
      if (env.cycle - env.go_cycle <= RSF_GO_LAT) continue;
      if (need_progress && !(env.spray_voq >= 0 && env.spray_voq / RSF_NUM_CLASSES == K &&
                             env.pkts[env.spray_voq].size() >= 2))
        continue;
      return;
    end
    env.fail($sformatf("no moment found to take peer %0d out with a packet in progress", K));
  endtask

  task automatic load(int per_class, int salt);
    for (int c = 0; c < RSF_NUM_CLASSES; c++)
      for (int i = 0; i < per_class; i++) begin
        int len = 3 + (c + 2 * i + salt) % 6;
        env.add_packet(voq(c), len);
        loaded += len;
      end
  endtask

  task automatic turn_off(bit by_count);
    off_cycle = env.cycle;
    charged_left = 1;
    k_on = 0;
    if (by_count) begin
      env.ep_count = K;
      bus.csr_ep_count = RSF_EPCNT_W'(K);
    end else begin
      env.peer_en[K] = 1'b0;
      bus.csr_peer_en = env.peer_en;
    end

    // cells of K still on their way are refused by the unit
    for (int k = env.to_dut.size() - 1; k >= 0; k--) if (env.to_dut[k].peer == K) env.to_dut.delete(k);
    for (int k = env.rx_fifo.size() - 1; k >= 0; k--) if (env.rx_fifo[k].peer == K) env.rx_fifo.delete(k);

    // The flows toward K lose their sync as at a loss and must take a new
    // epoch. The windows of K's flows are left alone.
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      int v = voq(c);
      win_before[c] = env.syn_obs[v];
      if (env.src_synced[v]) begin
        env.src_synced[v] = 0;
        env.src_event[v] = env.cycle;
        env.src_old_epoch[v] = env.src_epoch[v];
        env.src_epoch[v] = -1;
      end
    end

    // ingress flushes a removed destination, all but the packet started
    if (by_count)
      for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
        int v = voq(c);
        int keep = (env.in_flight[v] || env.spray_voq == v) ? 1 : 0;
        while (env.pkts[v].size() > keep) begin
          flushed += env.pkts[v][env.pkts[v].size()-1];
          void'(env.pkts[v].pop_back());
        end
        env.send_update(v, 0);
      end
    $display("[%0d] peer %0d out by %s, %0d cells flushed", env.cycle, K, by_count ? "EP_COUNT" : "PEER_EN",
             flushed);
  endtask

  task automatic turn_on(bit by_count, bit check_first);
    on_cycle = env.cycle;
    k_on = 1;
    if (by_count) begin
      env.ep_count = 4;
      bus.csr_ep_count = RSF_EPCNT_W'(4);
    end else begin
      env.peer_en[K] = 1'b1;
      bus.csr_peer_en = env.peer_en;
    end

    // silence and cadence of K count from here
    env.last_accept[K] = env.cycle;
    env.last_unreached[K] = env.cycle;

    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      gate[c] = 1;
      sync_seen[c] = 0;
      answered[c] = 0;
      req_flagged[c] = 0;
      if (env.syn_obs[voq(c)] != win_before[c])
        env.fail($sformatf("window %0d synced %0d after peer %0d was out, %0d before", voq(c),
                           env.syn_obs[voq(c)], K, win_before[c]));
    end
    first_pending = check_first;
    lost_flagged = 0;
    $display("[%0d] peer %0d back after %0d cycles", env.cycle, K, env.cycle - off_cycle);
  endtask

  // What a peer does when it counts us lost: its windows of our flows and
  // its own flows toward us lose their sync.
  function automatic void peer_counts_loss();
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      env.peers[K].w_synced[c] = 0;
      env.peers[K].w_resync[c] = 0;
      if (env.peers[K].s_synced[c]) env.peers[K].src_unsync(c);
    end
    $display("[%0d] peer %0d counts this endpoint lost", env.cycle, K);
  endfunction

  task automatic drain_and_check(string label);
    int waited = 0;
    int delivered;
    while (busy_toward_k() && waited < DRAIN_LIMIT) begin
      step();
      waited++;
    end
    run_steps(2 * REFRESH);

    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      int v = voq(c);
      if (env.pkts[v].size() != 0 || env.spray_voq == v)
        env.fail($sformatf("%s: VOQ %0d still holds %0d packets", label, v, env.pkts[v].size()));
      if (!answered[c])
        env.fail($sformatf("%s: flow of VOQ %0d never synced again, sync request seen %0d", label, v,
                           sync_seen[c]));
      if (last_sync[c]) env.fail($sformatf("%s: flow of VOQ %0d still asks for a sync", label, v));
    end
    delivered = env.peers[K].cells_received - received_start;
    if (delivered != loaded - flushed)
      env.fail($sformatf("%s: peer %0d received %0d cells, %0d given less %0d flushed", label, K, delivered,
                         loaded, flushed));
    $display("[%0d] %s done, %0d cells delivered", env.cycle, label, delivered);
  endtask

  task automatic start_case(string label);
    $display("[%0d] ---- %s", env.cycle, label);
    received_start = env.peers[K].cells_received;
    loaded = 0;
    flushed = 0;
    foreach (gate[c]) begin
      gate[c] = 0;
      answered[c] = 1;
    end
  endtask

  // Peer K out for off_len cycles with a packet in progress toward it and
  // more queued behind it.
  //
  // A brief absence starts with nothing toward K and its packets come after
  // the enable. The modeled peer applies a sync at once, while a real window
  // defers it until the cells still in flight have arrived.
  task automatic off_and_on(string label, bit by_count, int off_len, bit peer_loses, int peer_late);
    bit brief = off_len < SETTLE;
    start_case(label);
    if (!brief) load(PKTS, off_len % 5);
    wait_moment(!brief);
    turn_off(by_count);
    for (int n = 0; n < off_len; n++) begin
      step();
      if (peer_loses && n == LOSS_TICKS * TICK + 400) peer_counts_loss();
    end
    if (peer_late > 0) env.peers[K].silent_until = env.cycle + peer_late;
    turn_on(by_count, off_len > 2 * TICK);
    if (by_count) load(2, 1);
    if (brief) load(PKTS, 2);
    drain_and_check(label);
  endtask

  // The window of K asks one flow for a resync. Its sync request is out and
  // unanswered when K leaves the enabled set.
  task automatic outstanding_sync(string label);
    int v = voq(SYNC_CLASS);
    int takes;
    start_case(label);
    if (last_sync[SYNC_CLASS]) env.fail($sformatf("flow of VOQ %0d not synced at the start", v));
    takes = sync_takes[SYNC_CLASS];
    env.peers[K].w_resync[SYNC_CLASS] = 1;
    env.peers[K].w_resync_epoch[SYNC_CLASS] = req_epoch[SYNC_CLASS];
    env.peers[K].w_urgent[SYNC_CLASS] = 1;
    for (int n = 0; n < 3000 && sync_takes[SYNC_CLASS] == takes; n++) step();
    if (sync_takes[SYNC_CLASS] == takes) env.fail($sformatf("flow of VOQ %0d sent no sync after the resync", v));

    // K keeps quiet, so the sync stays unanswered
    env.peers[K].auto_ctl = 0;
    repeat (2) begin
      env.add_packet(v, 5);
      loaded += 5;
    end
    run_steps(200);
    wait_moment(0);
    turn_off(0);
    run_steps(300);
    turn_on(0, 0);

    // K answers only the sync requests sent after the enable
    takes = sync_takes[SYNC_CLASS];
    for (int n = 0; n < 2000 && sync_takes[SYNC_CLASS] == takes; n++) step();
    if (sync_takes[SYNC_CLASS] == takes)
      env.fail($sformatf("flow of VOQ %0d sent no sync request after the enable", v));
    env.peers[K].auto_ctl = 1;
    drain_and_check(label);
  endtask

  initial begin
    env = new(bus, "crd_peer_off");
    env.ep_id = 0;
    env.ep_count = 4;
    env.peer_en = 16'h000F;
    env.refresh = REFRESH;
    k_on = 1;
    off_cycle = -1;
    on_cycle = 0;
    charged_left = 0;
    first_pending = 0;
    lost_flagged = 0;
    foreach (gate[c]) begin
      gate[c] = 0;
      sync_seen[c] = 0;
      answered[c] = 1;
      req_flagged[c] = 0;
      last_sync[c] = 0;
      sync_takes[c] = 0;
      req_epoch[c] = 0;
    end
    env.reset_and_enable(10);
    run_steps(env.quiet_len + 1500);
    for (int c = 0; c < RSF_NUM_CLASSES; c++)
      if (!env.src_synced[voq(c)] || !env.syn_obs[voq(c)])
        env.fail($sformatf("flow %0d synced %0d, window %0d synced %0d before the cases", voq(c),
                           env.src_synced[voq(c)], voq(c), env.syn_obs[voq(c)]));

    // +case=<n> runs one case alone
    if (!$value$plusargs("case=%d", only)) only = 0;
    if (only == 0 || only == 1) off_and_on("PEER_EN clear while the peer keeps us", 0, 1500, 0, 0);
    if (only == 0 || only == 2) off_and_on("EP_COUNT below the peer", 1, 4000, 1, 0);
    if (only == 0 || only == 3) off_and_on("PEER_EN clear long past the loss time", 0, 8000, 1, 3 * TICK);
    if (only == 0 || only == 4) off_and_on("PEER_EN clear and set", 0, 3, 0, 0);
    if (only == 0 || only == 5) outstanding_sync("PEER_EN clear with a sync outstanding");

    env.finish();
    $finish;
  end

  initial watchdog(120000);

endmodule
