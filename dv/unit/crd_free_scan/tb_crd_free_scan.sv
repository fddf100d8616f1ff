// rsf_crd restarting a synced peer, and reclaiming space for a blocked best-effort packet
module tb_crd_free_scan;
  import crd_tb_pkg::*;

  localparam int IDLE_PEERS = 11;
  localparam int GC_CLASS = 0;
  localparam int BE_CLASS = 2;
  localparam int BIG_PEER = 11;
  localparam int BIG_WIN = BIG_PEER * RSF_NUM_CLASSES + BE_CLASS;
  localparam int BIG_LEN = RSF_MAX_PKT_CELLS;
  localparam int IDLE_HOLD = RSF_GRANT_UNIT - 1;
  // 96 cells of credit space. The idle windows of both tiers hold 66 of them,
  // which leaves too little for the big packet, while the 33 of the GC tier
  // alone would not block it.
  localparam int SCHED_PART = 416;

  // peer driven by hand for the restart
  localparam int RESTART_PEER = 12;
  localparam int RESTART_WIN = RESTART_PEER * RSF_NUM_CLASSES + GC_CLASS;
  localparam int EPOCH = 5;
  localparam int OLD_START = 700;
  localparam int NEW_START = 3000;

  `include "crd_bench.svh"
  `include "unit_end.svh"

  crd_env env;
  int idle_epoch[RSF_NUM_WIN];
  int idle_span[RSF_NUM_WIN];
  int big_epoch;
  int reserved_idle;
  int reserved_be;
  int bound;
  int start_cycle;
  int grant_cycle;
  int first_resync;
  int resyncs_before;
  int sent_before;
  int pulses;
  int restarts;
  int waited;

  function automatic bit is_idle(int w);
    return w / RSF_NUM_CLASSES < IDLE_PEERS &&
           (w % RSF_NUM_CLASSES == GC_CLASS || w % RSF_NUM_CLASSES == BE_CLASS);
  endfunction

  function automatic bit is_idle_be(int w);
    return is_idle(w) && w % RSF_NUM_CLASSES == BE_CLASS;
  endfunction

  // A sync request with nothing queued, so the window reserves no space
  function automatic logic [RSF_CTL_BODY_W-1:0] sync_request(int start);
    crd_msg m = new();
    m.req_valid[GC_CLASS] = 1;
    m.req_sync[GC_CLASS] = 1;
    m.req_epoch[GC_CLASS] = EPOCH;
    m.req_next[GC_CLASS] = start;
    m.req_end[GC_CLASS] = start;
    m.req_backlog[GC_CLASS] = 0;
    return m.pack();
  endfunction

  function automatic int span(int w);
    return seq_dist(env.freed[w], env.vif_limit(w));
  endfunction

  initial begin
    crd_msg announcement;

    env = new(bus, "crd_free_scan");
    env.ep_id = 13;
    env.ep_count = 14;
    env.peer_en = 16'h3FFF;
    env.class_mode = {RSF_MODE_SCHED, RSF_MODE_BE, RSF_MODE_GC, RSF_MODE_GC};
    env.sched_part = SCHED_PART;
    env.peer_ctl_min = 48;
    env.peer_ctl_max = 96;
    env.peers[RESTART_PEER].auto_ctl = 0;
    env.hold_peer[RESTART_PEER] = 1;
    env.reset_and_enable(10);
    env.run(env.quiet_len + 200);

    // The window syncs, and its peer restarts while the window is still synced.
    env.inject(RESTART_PEER, 900, sync_request(OLD_START));
    env.run(800);
    if (!env.syn_obs[RESTART_WIN] || env.vif_limit(RESTART_WIN) != OLD_START)
      env.fail($sformatf("window %0d synced %0d limit %0d before the restart", RESTART_WIN,
                         env.syn_obs[RESTART_WIN], env.vif_limit(RESTART_WIN)));
    restarts = env.restart_evts;
    announcement = new();
    announcement.restart = 1;
    env.inject(RESTART_PEER, 0, announcement.pack());
    env.run(50);
    if (env.restart_evts != restarts + 1)
      env.fail($sformatf("%0d restart events for one announcement", env.restart_evts - restarts));
    if (env.syn_obs[RESTART_WIN]) env.fail("window still synced after the restart announcement");

    // The new life reuses the old epoch. The restart has made the window forget it, so
    // the request syncs the window at once and gets no resync.
    env.run(env.quiet_len);
    pulses = env.sync_pulses;
    env.inject(RESTART_PEER, 1, sync_request(NEW_START));
    waited = 0;
    while (env.sync_pulses == pulses && waited < 600) begin
      env.run(1);
      waited++;
    end
    if (env.sync_pulses == pulses) env.fail("the first sync request after the restart was not applied");
    env.run(400);
    if (!env.syn_obs[RESTART_WIN] || env.win_epoch[RESTART_WIN] != EPOCH ||
        env.vif_limit(RESTART_WIN) != NEW_START)
      env.fail($sformatf("window %0d synced %0d epoch %0d limit %0d after the restart", RESTART_WIN,
                         env.syn_obs[RESTART_WIN], env.win_epoch[RESTART_WIN],
                         env.vif_limit(RESTART_WIN)));

    // sync of every other flow toward the unit
    env.run(500);
    for (int w = 0; w < RSF_NUM_WIN; w++)
      if (env.peer_enabled(w / RSF_NUM_CLASSES) && w / RSF_NUM_CLASSES != RESTART_PEER
          && env.class_is_credit(w % RSF_NUM_CLASSES) && !env.syn_obs[w])
        env.fail($sformatf("window %0d not synced before the traffic", w));

    // One cell on each idle flow, GC first so that the completions never wait for space.
    // Each window is left holding the rest of its grant unit.
    for (int p = 0; p < IDLE_PEERS; p++) env.peers[p].s_pkts[GC_CLASS].push_back(1);
    env.run(3000);
    for (int p = 0; p < IDLE_PEERS; p++) env.peers[p].s_pkts[BE_CLASS].push_back(1);
    env.run(3000);

    reserved_idle = 0;
    reserved_be = 0;
    for (int w = 0; w < RSF_NUM_WIN; w++) begin
      automatic int expect_span = is_idle(w) ? IDLE_HOLD : 0;
      if (span(w) != expect_span)
        env.fail($sformatf("window %0d holds %0d cells after its packet, expected %0d", w, span(w),
                           expect_span));
      reserved_idle += span(w);
      if (is_idle_be(w)) reserved_be += span(w);
      idle_span[w] = span(w);
      idle_epoch[w] = env.peers[w/RSF_NUM_CLASSES].s_epoch[w%RSF_NUM_CLASSES];
    end
    if (env.credit_space() - reserved_idle >= BIG_LEN)
      env.fail($sformatf("%0d cells free, the big packet would not block",
                         env.credit_space() - reserved_idle));
    if (env.credit_space() - reserved_idle + reserved_be < BIG_LEN)
      env.fail("reclaim from the BE tier alone would not make room for the big packet");
    big_epoch = env.peers[BIG_PEER].s_epoch[BE_CLASS];
    sent_before = env.peers[BIG_PEER].cells_sent;

    // A starving BE window reclaims from the idle windows of its own tier only.
    for (int w = 0; w < RSF_NUM_WIN; w++)
      if (is_idle_be(w)) env.resync_ok_epoch[w] = env.win_epoch[w];
    resyncs_before = env.resyncs_seen;

    env.peers[BIG_PEER].s_pkts[BE_CLASS].push_back(BIG_LEN);
    start_cycle = -1;
    repeat (2000) begin
      env.run(1);
      if (env.win_end[BIG_WIN] == seq_add(env.win_next[BIG_WIN], BIG_LEN)) begin
        start_cycle = env.cycle;
        break;
      end
    end
    if (start_cycle < 0) env.fail("request for the 32-cell packet never reached the unit");

    // The wait is noticed between one and two refresh periods after the request, and then
    // the resync and the sync request make one round trip through the planes.
    bound = 2 * env.refresh + 2 * (env.lat_max + CTL_SPACING) + env.peer_ctl_max;
    grant_cycle = -1;
    first_resync = -1;
    for (int k = 0; start_cycle >= 0 && k < bound + 2000 && grant_cycle < 0; k++) begin
      env.run(1);
      if (first_resync < 0 && env.resyncs_seen != resyncs_before) first_resync = env.cycle;
      if (!seq_ahead(env.win_end[BIG_WIN], env.vif_limit(BIG_WIN))) grant_cycle = env.cycle;
    end
    if (start_cycle >= 0 && (grant_cycle < 0 || grant_cycle - start_cycle > bound))
      env.fail($sformatf("32-cell BE packet not granted within %0d cycles of its request", bound));
    if (first_resync < 0) env.fail("no resync was sent to an idle BE window");
    else if (first_resync - start_cycle < env.refresh)
      env.fail($sformatf("reclaim started %0d cycles after the request, before one refresh period",
                         first_resync - start_cycle));

    env.run(2 * env.refresh);

    // BE flows resynced once and empty, GC flows untouched
    for (int w = 0; w < RSF_NUM_WIN; w++) begin
      automatic int p = w / RSF_NUM_CLASSES;
      automatic int c = w % RSF_NUM_CLASSES;
      if (!is_idle(w)) continue;
      if (!env.peers[p].s_synced[c] || !env.syn_obs[w])
        env.fail($sformatf("idle flow of window %0d not synced", w));
      if (is_idle_be(w)) begin
        if (env.peers[p].s_epoch[c] != ((idle_epoch[w] + 1) & EPOCH_MASK))
          env.fail($sformatf("idle BE flow of window %0d has epoch %0d, expected one resync from %0d",
                             w, env.peers[p].s_epoch[c], idle_epoch[w]));
        if (span(w) != 0) env.fail($sformatf("idle BE window %0d still reserves %0d cells", w, span(w)));
      end else begin
        if (env.peers[p].s_epoch[c] != idle_epoch[w])
          env.fail($sformatf("idle GC flow of window %0d moved from epoch %0d to %0d", w,
                             idle_epoch[w], env.peers[p].s_epoch[c]));
        if (span(w) != idle_span[w])
          env.fail($sformatf("idle GC window %0d reserves %0d cells, %0d before the reclaim", w,
                             span(w), idle_span[w]));
      end
    end
    if (env.peers[BIG_PEER].s_epoch[BE_CLASS] != big_epoch || !env.peers[BIG_PEER].s_synced[BE_CLASS])
      env.fail("the waiting flow was resynced");
    if (env.peers[BIG_PEER].cells_sent - sent_before != BIG_LEN)
      env.fail($sformatf("twelfth source sent %0d cells of its packet",
                         env.peers[BIG_PEER].cells_sent - sent_before));
    $display("idle windows held %0d cells, BE packet granted %0d cycles after its request (bound %0d)",
             reserved_idle, grant_cycle - start_cycle, bound);

    env.finish();
    $finish;
  end

  initial watchdog(40000);

endmodule
