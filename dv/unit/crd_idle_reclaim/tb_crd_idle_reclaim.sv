// rsf_crd reclaiming credit space from idle windows for a blocked 32-cell packet
module tb_crd_idle_reclaim;
  import crd_tb_pkg::*;

  localparam int IDLE_PEERS = 11;
  localparam int CREDIT_CLASSES = 3;
  localparam int BIG_PEER = 11;
  localparam int BIG_WIN = BIG_PEER * RSF_NUM_CLASSES;
  localparam int BIG_LEN = RSF_MAX_PKT_CELLS;
  localparam int IDLE_HOLD = RSF_GRANT_UNIT - 1;
  localparam int NUM_HELD = 3;

  `include "crd_bench.svh"
  `include "unit_end.svh"

  crd_env env;
  int held_win[NUM_HELD] = '{0, 5, 10};
  bit held[RSF_NUM_WIN];
  int freed_count[RSF_NUM_WIN];
  int idle_epoch[RSF_NUM_WIN];
  int first_next[RSF_NUM_WIN];
  int big_epoch;
  int reserved_idle;
  int bound;
  int start_cycle;
  int grant_cycle;
  int first_resync;
  int resyncs_before;
  int sent_before[RSF_NUM_EP];
  bit deferred_seen[NUM_HELD];

  function automatic int win_limit(int w);
    return env.vif_limit(w);
  endfunction

  function automatic bit is_idle(int w);
    return w / RSF_NUM_CLASSES < IDLE_PEERS && w % RSF_NUM_CLASSES < CREDIT_CLASSES;
  endfunction

  function automatic int flow_sent(int w);
    return seq_dist(first_next[w], env.peers[w/RSF_NUM_CLASSES].s_next[w%RSF_NUM_CLASSES]);
  endfunction

  // Free the cells in order like the ROB, except on windows whose egress we hold back
  task automatic step();
    for (int w = 0; w < RSF_NUM_WIN; w++)
      if (!held[w] && env.present[w][env.freed[w]] && $urandom_range(2) == 0) begin
        env.present[w][env.freed[w]] = 0;
        env.freed[w] = seq_add(env.freed[w], 1);
        env.cells_freed++;
        freed_count[w]++;
      end

    // A sync request of a held window may wait as long as its cell is not freed.
    for (int w = 0; w < RSF_NUM_WIN; w++)
      if (held[w])
        foreach (env.exp_sync_due[w][k])
          if (env.exp_sync_due[w][k] < env.cycle + 32) env.exp_sync_due[w][k] = env.cycle + 32;

    env.run(1);

    // a sync that overtakes an unfreed cell loses it
    if (bus.crd_sync_valid) begin
      automatic int w = int'(bus.crd_sync_win);
      if (freed_count[w] != flow_sent(w))
        env.fail($sformatf("window %0d synced to %0d with %0d of its %0d cells freed", w,
                           int'(bus.crd_sync_seq), freed_count[w], flow_sent(w)));
    end
  endtask

  task automatic run_steps(int cycles);
    repeat (cycles) step();
  endtask

  initial begin
    env = new(bus, "crd_idle_reclaim");
    env.ep_id = 12;
    env.ep_count = 13;
    env.peer_en = 16'h1FFF;
    env.class_mode = {RSF_MODE_SCHED, RSF_MODE_BE, RSF_MODE_GC, RSF_MODE_GC};
    env.sched_part = 384;
    env.rob_auto = 0;
    env.peer_ctl_min = 48;
    env.peer_ctl_max = 96;
    for (int w = 0; w < RSF_NUM_WIN; w++) begin
      held[w] = 0;
      freed_count[w] = 0;
    end
    foreach (held_win[k]) begin
      held[held_win[k]] = 1;
      deferred_seen[k] = 0;
    end
    env.reset_and_enable(10);
    for (int w = 0; w < RSF_NUM_WIN; w++)
      first_next[w] = env.peers[w/RSF_NUM_CLASSES].s_next[w%RSF_NUM_CLASSES];

    // sync of every flow toward the unit
    run_steps(env.quiet_len + 1500);
    for (int w = 0; w < RSF_NUM_WIN; w++)
      if (env.peer_enabled(w / RSF_NUM_CLASSES) && env.class_is_credit(w % RSF_NUM_CLASSES)
          && !env.syn_obs[w])
        env.fail($sformatf("window %0d not synced before the traffic", w));

    // one 64-byte packet on each idle flow
    for (int p = 0; p < IDLE_PEERS; p++)
      for (int c = 0; c < CREDIT_CLASSES; c++) env.peers[p].s_pkts[c].push_back(1);
    run_steps(3000);

    reserved_idle = 0;
    for (int w = 0; w < RSF_NUM_WIN; w++) begin
      automatic int span = seq_dist(env.freed[w], win_limit(w));
      automatic int expect_span = !is_idle(w) ? 0 : held[w] ? RSF_GRANT_UNIT : IDLE_HOLD;
      if (span != expect_span)
        env.fail($sformatf("window %0d holds %0d cells after its packet, expected %0d", w, span,
                           expect_span));
      if (is_idle(w)) reserved_idle += span;
      idle_epoch[w] = env.peers[w/RSF_NUM_CLASSES].s_epoch[w%RSF_NUM_CLASSES];
    end
    if (reserved_idle != IDLE_PEERS * CREDIT_CLASSES * IDLE_HOLD + NUM_HELD)
      env.fail($sformatf("idle flows hold %0d cells", reserved_idle));
    if (env.credit_space() - reserved_idle >= BIG_LEN)
      env.fail($sformatf("%0d cells free, the big packet would not block",
                         env.credit_space() - reserved_idle));
    big_epoch = env.peers[BIG_PEER].s_epoch[0];
    for (int p = 0; p < RSF_NUM_EP; p++) sent_before[p] = env.peers[p].cells_sent;

    // Reclaim may resync every idle window with its applied epoch, and no other window.
    for (int w = 0; w < RSF_NUM_WIN; w++) if (is_idle(w)) env.resync_ok_epoch[w] = env.win_epoch[w];
    resyncs_before = env.resyncs_seen;

    // the 2,048-byte packet of the twelfth source
    env.peers[BIG_PEER].s_pkts[0].push_back(BIG_LEN);
    start_cycle = -1;
    repeat (2000) begin
      step();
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
    for (int k = 0; start_cycle >= 0 && k < bound + 2000; k++) begin
      automatic bit all_deferred = 1;
      step();
      if (first_resync < 0 && env.resyncs_seen != resyncs_before) first_resync = env.cycle;
      if (grant_cycle < 0 && !seq_ahead(env.win_end[BIG_WIN], win_limit(BIG_WIN))) begin
        grant_cycle = env.cycle;
        $display("[%0d] 32-cell packet granted %0d cycles after its request, bound %0d", env.cycle,
                 grant_cycle - start_cycle, bound);
      end
      foreach (held_win[h]) begin
        if (env.exp_sync_seq[held_win[h]].size() != 0) deferred_seen[h] = 1;
        all_deferred &= deferred_seen[h];
      end
      if (grant_cycle >= 0 && all_deferred) break;
    end

    if (start_cycle >= 0 && (grant_cycle < 0 || grant_cycle - start_cycle > bound))
      env.fail($sformatf("32-cell packet not granted within %0d cycles of its request", bound));
    if (first_resync < 0) env.fail("no resync was sent to an idle window");
    else if (first_resync - start_cycle < env.refresh)
      env.fail($sformatf("reclaim started %0d cycles after the request, before one refresh period",
                         first_resync - start_cycle));
    foreach (held_win[h])
      if (!deferred_seen[h])
        env.fail($sformatf("held window %0d never got a sync request", held_win[h]));

    // the held cells leave the ROB and their deferred syncs apply
    run_steps(200);
    foreach (held_win[h]) held[held_win[h]] = 0;
    run_steps(2 * env.refresh);

    // every idle flow resynced and empty, nothing lost
    for (int w = 0; w < RSF_NUM_WIN; w++) begin
      automatic int p = w / RSF_NUM_CLASSES;
      automatic int c = w % RSF_NUM_CLASSES;
      if (!is_idle(w)) continue;
      if (env.peers[p].s_epoch[c] != ((idle_epoch[w] + 1) & EPOCH_MASK))
        env.fail($sformatf("idle flow of window %0d has epoch %0d, expected one resync from %0d", w,
                           env.peers[p].s_epoch[c], idle_epoch[w]));
      if (!env.peers[p].s_synced[c])
        env.fail($sformatf("idle flow of window %0d not synced again", w));
      if (!env.syn_obs[w] || seq_dist(env.freed[w], win_limit(w)) != 0)
        env.fail($sformatf("window %0d still reserves %0d cells", w,
                           seq_dist(env.freed[w], win_limit(w))));
    end
    if (env.peers[BIG_PEER].s_epoch[0] != big_epoch || !env.peers[BIG_PEER].s_synced[0])
      env.fail("the waiting flow was resynced");
    if (env.peers[BIG_PEER].cells_sent - sent_before[BIG_PEER] != BIG_LEN)
      env.fail($sformatf("twelfth source sent %0d cells of its packet",
                         env.peers[BIG_PEER].cells_sent - sent_before[BIG_PEER]));
    for (int p = 0; p <= BIG_PEER; p++) begin
      automatic int freed_total = 0;
      for (int c = 0; c < RSF_NUM_CLASSES; c++) freed_total += freed_count[p*RSF_NUM_CLASSES+c];
      if (freed_total != env.peers[p].cells_sent)
        env.fail($sformatf("peer %0d sent %0d cells, %0d left the ROB", p, env.peers[p].cells_sent,
                           freed_total));
    end
    $display("idle windows held %0d cells, reclaim began %0d cycles after the request",
             reserved_idle, first_resync - start_cycle);

    env.finish();
    $finish;
  end

  initial watchdog(40000);

endmodule
