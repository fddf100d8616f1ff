// rsf_crd losing a silent peer while two others keep their traffic
module tb_crd_peer_lost;
  import crd_tb_pkg::*;

  localparam int LOST = 0;
  localparam int REFRESH = 512;
  localparam int TICK = REFRESH - 63;
  localparam int LOSS_TICKS = 6;
  // 128 cells of credit space, so the lost peer's reservation blocks the others
  localparam int SCHED_PART = 384;
  localparam int PKT_LEN = 8;
  localparam int NUM_LIVE = 2;

  `include "crd_bench.svh"
  `include "unit_end.svh"

  crd_env env;
  int live[NUM_LIVE] = '{1, 2};
  bit held[RSF_NUM_WIN];
  int lost_cycle;
  int silence;
  int lost_reserved;
  int lost_span[RSF_NUM_CLASSES];
  bit dropped[RSF_NUM_CLASSES];
  int live_before;
  int live_after;
  int live_goes;
  int lost_goes;
  int flushed_cells;
  int received_before[RSF_NUM_EP];

  function automatic int span(int w);
    return env.syn_obs[w] ? seq_dist(env.freed[w], env.vif_limit(w)) : 0;
  endfunction

  function automatic int live_reserved();
    int total = 0;
    foreach (live[k])
      for (int c = 0; c < RSF_NUM_CLASSES; c++) total += span(live[k] * RSF_NUM_CLASSES + c);
    return total;
  endfunction

  // rob frees in order, except on the windows held back
  task automatic step();
    for (int w = 0; w < RSF_NUM_WIN; w++)
      if (!held[w] && env.present[w][env.freed[w]] && $urandom_range(2) == 0) begin
        env.present[w][env.freed[w]] = 0;
        env.freed[w] = seq_add(env.freed[w], 1);
        env.cells_freed++;
      end
    env.run(1);

    foreach (live[k])
      if (bus.crd_peer_lost[live[k]]) env.fail($sformatf("live peer %0d counted lost", live[k]));
    if (lost_cycle >= 0 && !bus.crd_peer_lost[LOST]) env.fail("lost peer came back without a control cell");
    if (bus.crd_go_done && bus.crd_go_ok && lost_cycle >= 0) begin
      if (env.go_voq / RSF_NUM_CLASSES == LOST && env.cycle > lost_cycle + SETTLE)
        lost_goes++;
      else if (env.go_voq / RSF_NUM_CLASSES != LOST) live_goes++;
    end
    if (bus.crd_sync_valid && lost_cycle >= 0 && bus.crd_sync_win / RSF_NUM_CLASSES == LOST)
      dropped[bus.crd_sync_win % RSF_NUM_CLASSES] = 1;
  endtask

  task automatic run_steps(int cycles);
    repeat (cycles) step();
  endtask

  initial begin
    env = new(bus, "crd_peer_lost");
    env.ep_id = 3;
    env.ep_count = 4;
    env.peer_en = 16'h000F;
    env.refresh = REFRESH;
    env.sched_part = SCHED_PART;
    env.rob_auto = 0;
    foreach (held[w]) held[w] = 0;
    lost_cycle = -1;
    live_goes = 0;
    lost_goes = 0;
    flushed_cells = 0;
    foreach (dropped[c]) dropped[c] = 0;
    env.reset_and_enable(10);
    run_steps(env.quiet_len + 1500);
    for (int w = 0; w < 3 * RSF_NUM_CLASSES; w++)
      if (!env.syn_obs[w]) env.fail($sformatf("window %0d not synced before the traffic", w));

    // The peer to be lost takes credit on both GC windows and its cells stay in rob.
    held[LOST*RSF_NUM_CLASSES+0] = 1;
    held[LOST*RSF_NUM_CLASSES+1] = 1;
    repeat (12) begin
      env.peers[LOST].s_pkts[0].push_back(PKT_LEN);
      env.peers[LOST].s_pkts[1].push_back(PKT_LEN);
    end
    run_steps(2000);

    // The live peers ask for more than is left while their first windows are held.
    foreach (live[k]) begin
      held[live[k]*RSF_NUM_CLASSES] = 1;
      repeat (20) env.peers[live[k]].s_pkts[0].push_back(PKT_LEN);
    end
    run_steps(1500);
    lost_reserved = 0;
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      lost_span[c] = span(LOST * RSF_NUM_CLASSES + c);
      lost_reserved += lost_span[c];
    end
    live_before = live_reserved();
    $display("[%0d] lost peer reserves %0d cells, live peers %0d", env.cycle, lost_reserved, live_before);
    if (lost_reserved < 2 * RSF_COMPL_RESERVE)
      env.fail($sformatf("peer %0d reserves only %0d cells, too few to block the others", LOST,
                         lost_reserved));
    if (live_before > env.credit_space() - lost_reserved)
      env.fail($sformatf("live peers reserve %0d cells next to %0d of the lost peer", live_before,
                         lost_reserved));

    // power loss, with traffic toward every peer
    env.peers[LOST].silent_until = 1 << 30;
    for (int v = 0; v < 3 * RSF_NUM_CLASSES; v++)
      if (env.class_is_credit(v % RSF_NUM_CLASSES)) env.add_packet(v, 1 + v % 5);
    while (!bus.crd_peer_lost[LOST] && env.cycle - env.last_accept[LOST] < (LOSS_TICKS + 2) * TICK)
      step();
    silence = env.cycle - env.last_accept[LOST];
    if (!bus.crd_peer_lost[LOST]) env.fail($sformatf("peer %0d not lost after %0d silent cycles", LOST, silence));
    else begin
      lost_cycle = env.cycle;
      $display("[%0d] peer %0d lost after %0d silent cycles", env.cycle, LOST, silence);
      if (silence < (LOSS_TICKS - 1) * TICK - 4 || silence > LOSS_TICKS * TICK + 16)
        env.fail($sformatf("peer lost after %0d silent cycles, six ticks of %0d give %0d to %0d", silence,
                           TICK, (LOSS_TICKS - 1) * TICK, LOSS_TICKS * TICK));
    end

    // Ingress flushes what waits for the lost peer and leaves a started packet alone.
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      automatic int v = LOST * RSF_NUM_CLASSES + c;
      automatic int keep = (env.in_flight[v] || env.spray_voq == v) ? 1 : 0;
      while (env.pkts[v].size() > keep) begin
        flushed_cells += env.pkts[v][env.pkts[v].size()-1];
        void'(env.pkts[v].pop_back());
      end
      env.send_update(v, 0);
    end

    // The lost peer's reservation goes back to the credit space.
    run_steps(3000);
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      automatic int w = LOST * RSF_NUM_CLASSES + c;
      if (env.syn_obs[w]) env.fail($sformatf("window %0d of the lost peer still synced", w));
      if (lost_span[c] != 0 && !dropped[c])
        env.fail($sformatf("window %0d held %0d cells and sent rob no sync", w, lost_span[c]));
    end
    live_after = live_reserved();
    $display("[%0d] live peers reserve %0d cells after the loss", env.cycle, live_after);
    if (live_after < env.credit_space() - RSF_COMPL_RESERVE - RSF_GRANT_UNIT)
      env.fail($sformatf("live peers reserve %0d cells after the loss, %0d of %0d should be theirs",
                         live_after, env.credit_space() - RSF_COMPL_RESERVE, env.credit_space()));

    // the live peers run free again, and the unit keeps sending to them
    foreach (live[k]) begin
      held[live[k]*RSF_NUM_CLASSES] = 0;
      received_before[live[k]] = env.peers[live[k]].cells_received;
      for (int c = 0; c < RSF_NUM_CLASSES; c++)
        if (env.class_is_credit(c)) repeat (3) env.add_packet(live[k] * RSF_NUM_CLASSES + c, PKT_LEN);
    end
    // one packet at a time leaves the unit, about 100 cells per 1,000 cycles
    run_steps(8 * REFRESH);
    foreach (live[k]) begin
      for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
        automatic int v = live[k] * RSF_NUM_CLASSES + c;
        if (env.pkts[v].size() != 0 || env.spray_voq == v)
          env.fail($sformatf("VOQ %0d of live peer %0d still holds %0d packets", v, live[k],
                             env.pkts[v].size()));
        if (!env.src_synced[v]) env.fail($sformatf("flow of VOQ %0d lost its sync", v));
      end
      if (env.peers[live[k]].cells_received == received_before[live[k]])
        env.fail($sformatf("live peer %0d received nothing after the loss", live[k]));
      if (env.peers[live[k]].s_pkts[0].size() != 0)
        env.fail($sformatf("live peer %0d still has %0d packets queued", live[k],
                           env.peers[live[k]].s_pkts[0].size()));
    end
    if (live_goes < NUM_LIVE * 3 * RSF_NUM_CLASSES)
      env.fail($sformatf("%0d goes toward the live peers after the loss", live_goes));
    if (lost_goes != 0) env.fail($sformatf("%0d goes toward the lost peer", lost_goes));
    if (!bus.crd_peer_lost[LOST]) env.fail("lost peer no longer lost at the end");
    $display("ingress flushed %0d cells for the lost peer, %0d goes toward the live peers", flushed_cells,
             live_goes);

    env.finish();
    $finish;
  end

  initial watchdog(40000);

endmodule
