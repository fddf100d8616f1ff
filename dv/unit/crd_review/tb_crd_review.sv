// rsf_crd cases of design review rows 1, 2 and 3
module tb_crd_review;
  import crd_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  crd_if bus (.clk(clk));
  crd_harness harness (.bus(bus));

  crd_env env;
  int peer_seq;
  int max_span;
  int epoch_old;
  int voq_next;

  function automatic int win_limit(int w);
    return env.vif_limit(w);
  endfunction

  // One request lane from peer 0 to the unit
  task automatic request(int c, bit sync, int epoch, int next, int pkt_end, int backlog, int seq);
    crd_msg m = new();
    m.req_valid[c] = 1;
    m.req_sync[c] = sync;
    m.req_epoch[c] = epoch;
    m.req_next[c] = next;
    m.req_end[c] = pkt_end;
    m.req_backlog[c] = backlog;
    env.inject(0, seq, m.pack());
    env.run(1);
  endtask

  task automatic grant(int c, bit resync, int epoch, int limit, int seq);
    crd_msg m = new();
    m.gnt_valid[c] = 1;
    m.gnt_resync[c] = resync;
    m.gnt_epoch[c] = epoch;
    m.gnt_limit[c] = limit;
    env.inject(0, seq, m.pack());
    env.run(1);
  endtask

  task automatic next_request(int c, bit sync, int epoch, int next, int pkt_end, int backlog);
    request(c, sync, epoch, next, pkt_end, backlog, peer_seq);
    peer_seq = seq_add(peer_seq, 1);
  endtask

  initial begin
    env = new(bus, "crd_review");
    env.ep_id = 1;
    env.ep_count = 2;
    env.peer_en = 16'h0003;
    env.rob_auto = 0;
    env.peers[0].auto_ctl = 0;
    env.reset_and_enable(10);
    env.run(env.quiet_len + 200);
    peer_seq = 10;

    // Row 1: cell 100 lost while the source is stuck on a 32-cell packet
    next_request(0, 1, 2, 100, 120, 72);
    env.run(200);
    env.freed[0] = 100;
    next_request(0, 0, 2, 140, 172, 32);
    max_span = 0;
    repeat (600) begin
      env.run(1);
      if (seq_dist(env.freed[0], win_limit(0)) > max_span) max_span = seq_dist(env.freed[0], win_limit(0));
    end
    if (max_span > RSF_WINDOW) env.fail($sformatf("row 1: window span reached %0d", max_span));
    if (!seq_ahead(172, win_limit(0))) env.fail($sformatf("row 1: limit %0d before the gap skip", win_limit(0)));

    // the gap timeout skips cell 100 and frees the cells before the stuck packet
    env.freed[0] = 140;
    env.run(600);
    if (seq_ahead(172, win_limit(0)))
      env.fail($sformatf("row 1: no completion grant to 172 after the skip, limit %0d", win_limit(0)));

    // Row 2: a request overtaken by its own data on a faster plane
    next_request(1, 1, 4, 500, 520, 40);
    env.run(300);
    env.freed[1] = 520;
    next_request(1, 0, 4, 500, 520, 40);
    next_request(1, 0, 4, 530, 540, 10);
    // stale, and it would force a resync if it were applied
    request(1, 0, 4, 900, 920, 30, seq_add(peer_seq, -2));
    env.run(2 * env.refresh);
    if (!env.syn_obs[1]) env.fail("row 2: window 1 lost its sync");
    if (env.resyncs_seen != 0) env.fail($sformatf("row 2: %0d resync grants", env.resyncs_seen));
    if (env.sync_pulses != 2) env.fail($sformatf("row 2: %0d window syncs, expected 2", env.sync_pulses));
    if (env.exp_stale != 1) env.fail("row 2: the late control cell was not the stale case");

    // Row 3: a late copy of a sync request after data started
    next_request(2, 1, 5, 700, 716, 16);
    env.run(300);
    env.freed[2] = 710;
    next_request(2, 1, 5, 700, 716, 16);
    // stale, and its new epoch would rewind the window if it were applied
    request(2, 1, 6, 700, 716, 16, seq_add(peer_seq, -3));
    env.run(300);
    if (env.sync_pulses != 3) env.fail($sformatf("row 3: %0d window syncs, expected 3", env.sync_pulses));
    if (seq_dist(710, win_limit(2)) >= RSF_SEQ_HALF)
      env.fail($sformatf("row 3: window 2 limit %0d rewound behind freed", win_limit(2)));

    // Row 3, source side: a late echo of an old epoch must not sync the flow again
    env.add_packet(3, 8);
    if (env.src_epoch[3] < 0) env.fail("row 3: no sync request for VOQ 3");
    else begin
      epoch_old = env.src_epoch[3];
      voq_next = env.ns[3];
      grant(3, 0, epoch_old, voq_next, peer_seq);
      peer_seq = seq_add(peer_seq, 1);
      env.run(100);
      if (!env.src_synced[3]) env.fail("row 3: VOQ 3 not synced by its echo");
      grant(3, 1, epoch_old, 0, peer_seq);
      peer_seq = seq_add(peer_seq, 1);
      env.run(100);
      grant(3, 0, epoch_old, seq_add(voq_next, 32), peer_seq);
      peer_seq = seq_add(peer_seq, 1);
      env.run(2 * env.refresh);
      if (env.pkts_sent != 0) env.fail("row 3: VOQ 3 sent on a grant of an old epoch");
      if (env.src_epoch[3] < 0) env.fail("row 3: no new sync request after the resync");
      else begin
        grant(3, 0, env.src_epoch[3], seq_add(voq_next, 8), peer_seq);
        peer_seq = seq_add(peer_seq, 1);
        env.run(300);
        if (env.pkts_sent != 1) env.fail("row 3: VOQ 3 did not send after the new echo");
      end
    end

    env.finish();
    $finish;
  end

  initial begin
    #(10 * 30000);
    $fatal(1, "watchdog timeout");
  end

endmodule
