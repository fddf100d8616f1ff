// rsf_crd losing a peer while its grant is in flight, the open protocol model counterexample
module tb_crd_peer_loss_stale_grant;
  import crd_tb_pkg::*;

  localparam int CLASS = 0;
  localparam int START = 2000;
  localparam int EPOCH = 5;
  localparam int PKT_LEN = 8;
  localparam int PKTS = 3;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  crd_if bus (.clk(clk));
  crd_harness harness (.bus(bus));

  crd_env env;
  int base_seq;
  int old_limit;
  int old_grants;
  int waited;
  int pulses;
  int excess;
  int worst;
  int first_cycle;
  int last_cycle;
  logic [RSF_CTL_BODY_W-1:0] sync_copy;

  function automatic logic [RSF_CTL_BODY_W-1:0] sync_request();
    crd_msg m = new();
    m.req_valid[CLASS] = 1;
    m.req_sync[CLASS] = 1;
    m.req_epoch[CLASS] = EPOCH;
    m.req_next[CLASS] = START;
    m.req_end[CLASS] = seq_add(START, PKT_LEN);
    m.req_backlog[CLASS] = PKTS * PKT_LEN;
    return m.pack();
  endfunction

  initial begin
    env = new(bus, "crd_peer_loss_stale_grant");
    env.ep_id = 1;
    env.ep_count = 2;
    env.peer_en = 16'h0003;
    env.refresh = 512;
    env.rob_auto = 0;
    env.peers[0].auto_ctl = 0;
    env.hold_peer[0] = 1;
    env.reset_and_enable(10);
    env.run(env.quiet_len + 200);
    base_seq = 700;

    // Peer 0 as source, unsynced with three packets queued for the unit
    env.peers[0].s_synced[CLASS] = 0;
    env.peers[0].s_epoch[CLASS] = EPOCH;
    env.peers[0].s_next[CLASS] = START;
    repeat (PKTS) env.peers[0].s_pkts[CLASS].push_back(PKT_LEN);

    // the window syncs and grants, and every grant stays in flight
    sync_copy = sync_request();
    env.inject(0, base_seq, sync_copy);
    env.run(800);
    old_limit = env.vif_limit(CLASS);
    old_grants = env.held.size();
    if (!env.syn_obs[CLASS] || old_limit == START)
      env.fail($sformatf("window %0d synced %0d limit %0d before the peer loss", CLASS, env.syn_obs[CLASS],
                         old_limit));

    // silence until the unit loses the peer
    waited = 0;
    while (!env.vif.crd_peer_lost[0] && waited < 8 * env.refresh) begin
      env.run(1);
      waited++;
    end
    if (!env.vif.crd_peer_lost[0]) env.fail("peer 0 never lost");
    env.run(100);

    // another copy of the sync, same epoch, newer control sequence
    pulses = env.sync_pulses;
    env.inject(0, seq_add(base_seq, 1), sync_copy);
    waited = 0;
    while (env.sync_pulses == pulses && waited < 400) begin
      env.run(1);
      waited++;
    end

    // The old grants reach the source now, ahead of anything newer. While
    // flow and window are synced to the same epoch, the source must not hold
    // credit past the window's limit.
    for (int k = 0; k < old_grants; k++) env.peers[0].receive(env.held[k].seq, env.held[k].payload);
    worst = 0;
    first_cycle = -1;
    repeat (2 * env.refresh) begin
      env.run(1);
      if (env.peers[0].s_synced[CLASS] && env.syn_obs[CLASS] && env.win_applied[CLASS] &&
          env.win_epoch[CLASS] == env.peers[0].s_epoch[CLASS]) begin
        excess = seq_dist(env.freed[CLASS], env.peers[0].s_limit[CLASS]) -
                 seq_dist(env.freed[CLASS], env.vif_limit(CLASS));
        if (excess > worst) worst = excess;
        if (excess > 0 && first_cycle < 0) first_cycle = env.cycle;
        if (excess > 0) last_cycle = env.cycle;
      end
    end
    if (worst > 0)
      env.fail($sformatf("source limit up to %0d cells past the window limit in cycles %0d to %0d (old grant to %0d)",
                         worst, first_cycle, last_cycle, old_limit));

    env.finish();
    $finish;
  end

  initial begin
    #(10 * 30000);
    $fatal(1, "watchdog timeout");
  end

endmodule
