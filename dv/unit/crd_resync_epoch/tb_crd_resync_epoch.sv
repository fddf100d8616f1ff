// rsf_crd as source taking resync demands of old and current epochs
module tb_crd_resync_epoch;
  import crd_tb_pkg::*;

  localparam int VOQ = 0;
  localparam int SHORT_LEN = 8;
  localparam int LONG_LEN = 16;
  localparam int LAST_LEN = 4;
  localparam int PROCESS = 40;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  crd_if bus (.clk(clk));
  crd_harness harness (.bus(bus));

  crd_env env;
  int peer_seq;
  int mark;
  int epoch;
  int start;
  int long_end;
  int resync_cycle;
  int finish_cycle;
  int waited;
  int sent;

  // request lanes of the flow taken from the unit, in take order
  int req_cycle[$];
  bit req_sync[$];
  int req_epoch[$];
  int req_next[$];
  int req_end[$];

  task automatic inject_msg(crd_msg m);
    env.inject(0, peer_seq, m.pack());
    peer_seq = seq_add(peer_seq, 1);
    step();
  endtask

  task automatic grant(bit resync, int gnt_epoch, int limit);
    crd_msg m = new();
    m.gnt_valid[VOQ] = 1;
    m.gnt_resync[VOQ] = resync;
    m.gnt_epoch[VOQ] = gnt_epoch & EPOCH_MASK;
    m.gnt_limit[VOQ] = limit;
    inject_msg(m);
  endtask

  task automatic step();
    env.run(1);
    while (mark < env.held.size()) begin
      crd_msg m = new();
      m.unpack(env.held[mark].payload);
      if (m.req_valid[VOQ]) begin
        req_cycle.push_back(env.held[mark].due);
        req_sync.push_back(m.req_sync[VOQ]);
        req_epoch.push_back(m.req_epoch[VOQ]);
        req_next.push_back(m.req_next[VOQ]);
        req_end.push_back(m.req_end[VOQ]);
      end
      mark++;
    end
  endtask

  task automatic run_steps(int cycles);
    repeat (cycles) step();
  endtask

  // Every request taken in [from, to] is a sync of the given epoch and next_seq,
  // and at least one was taken.
  task automatic expect_syncs(string what, int from, int to, int sync_epoch, int next_seq);
    int count = 0;
    foreach (req_cycle[k]) begin
      if (req_cycle[k] < from || req_cycle[k] > to) continue;
      count++;
      if (!req_sync[k] || req_epoch[k] != (sync_epoch & EPOCH_MASK) || req_next[k] != next_seq)
        env.fail($sformatf("%s: request in cycle %0d has sync %0d epoch %0d next_seq %0d, expected a sync of epoch %0d at %0d",
                           what, req_cycle[k], req_sync[k], req_epoch[k], req_next[k],
                           sync_epoch & EPOCH_MASK, next_seq));
    end
    if (count == 0) env.fail($sformatf("%s: no request between cycles %0d and %0d", what, from, to));
  endtask

  task automatic expect_normal(string what, int from, int to, int flow_epoch);
    int count = 0;
    foreach (req_cycle[k]) begin
      if (req_cycle[k] < from || req_cycle[k] > to) continue;
      count++;
      if (req_sync[k] || req_epoch[k] != flow_epoch)
        env.fail($sformatf("%s: request in cycle %0d has sync %0d epoch %0d, expected a normal request of epoch %0d",
                           what, req_cycle[k], req_sync[k], req_epoch[k], flow_epoch));
    end
    if (count == 0) env.fail($sformatf("%s: no request between cycles %0d and %0d", what, from, to));
  endtask

  task automatic wait_sent(int packets, int bound);
    waited = 0;
    while (env.pkts_sent < packets && waited < bound) begin
      step();
      waited++;
    end
    if (env.pkts_sent < packets)
      env.fail($sformatf("%0d packets sent, expected %0d", env.pkts_sent, packets));
  endtask

  initial begin
    env = new(bus, "crd_resync_epoch");
    env.ep_id = 1;
    env.ep_count = 2;
    env.peer_en = 16'h0003;
    env.refresh = 512;
    env.rob_auto = 0;
    env.peers[0].auto_ctl = 0;
    env.hold_peer[0] = 1;
    env.spray_min = 24;
    env.spray_max = 24;
    mark = 0;
    env.reset_and_enable(10);
    env.run(env.quiet_len + 200);
    peer_seq = 30;

    // first session
    env.add_packet(VOQ, SHORT_LEN);
    waited = 0;
    while (env.src_epoch[VOQ] < 0 && waited < 2 * env.refresh) begin
      step();
      waited++;
    end
    if (env.src_epoch[VOQ] < 0) $fatal(1, "no sync request for VOQ 0");
    epoch = env.src_epoch[VOQ];
    start = env.ns[VOQ];
    grant(0, epoch, seq_add(start, RSF_WINDOW));
    wait_sent(1, 1000);

    // Resyncs of other epochs leave the synced flow alone.
    resync_cycle = env.cycle;
    grant(1, epoch - 1, 0);
    grant(1, epoch + 3, 0);
    env.add_packet(VOQ, SHORT_LEN);
    wait_sent(2, 1000);
    run_steps(env.refresh);
    if (!env.src_synced[VOQ]) env.fail("flow lost its sync to a resync of another epoch");
    expect_normal("after old resyncs", resync_cycle + PROCESS, env.cycle, epoch);
    sent = env.pkts_sent;

    // A resync of the current epoch in the middle of a 16-cell packet
    env.add_packet(VOQ, LONG_LEN);
    env.add_packet(VOQ, LAST_LEN);
    waited = 0;
    while (!(env.spray_voq == VOQ && env.spray_left <= LONG_LEN / 2) && waited < 2000) begin
      step();
      waited++;
    end
    if (env.spray_voq != VOQ) env.fail("the long packet never started");
    long_end = seq_add(env.spray_seq, env.spray_left);
    grant(1, epoch, 0);
    resync_cycle = env.cycle;
    // a grant of the old session must not move anything now
    grant(0, epoch, seq_add(long_end, 40));
    finish_cycle = -1;
    waited = 0;
    while (finish_cycle < 0 && waited < 2000) begin
      step();
      waited++;
      if (env.pkts_sent == sent + 1) finish_cycle = env.cycle;
    end
    if (finish_cycle < 0) $fatal(1, "the long packet never finished");
    foreach (req_cycle[k])
      if (req_cycle[k] > resync_cycle + PROCESS && req_cycle[k] <= finish_cycle)
        env.fail($sformatf("request in cycle %0d while the packet of the old epoch was still going out",
                           req_cycle[k]));
    run_steps(env.refresh);
    expect_syncs("after the resync", finish_cycle + 1, env.cycle, epoch + 1, long_end);
    if (env.pkts_sent != sent + 1) env.fail("the last packet went out without a grant of the new epoch");

    // A late copy of the same resync now echoes an old epoch.
    resync_cycle = env.cycle;
    grant(1, epoch, 0);
    run_steps(env.refresh);
    expect_syncs("after a copy of the resync", resync_cycle, env.cycle, epoch + 1, long_end);

    // The destination refuses that sync too, twice. The flow moves on exactly once.
    grant(1, epoch + 1, 0);
    resync_cycle = env.cycle;
    grant(1, epoch + 1, 0);
    run_steps(env.refresh);
    expect_syncs("after a resync of the unsynced flow", resync_cycle + PROCESS, env.cycle, epoch + 2,
                 long_end);

    // the grant of the new epoch restarts the flow where the long packet ended
    grant(0, epoch + 2, seq_add(long_end, 32));
    env.add_packet(VOQ, SHORT_LEN);
    wait_sent(sent + 3, 2000);
    if (env.ns[VOQ] != seq_add(long_end, LAST_LEN + SHORT_LEN))
      env.fail($sformatf("flow next_seq %0d, expected %0d after the two packets of the new session",
                         env.ns[VOQ], seq_add(long_end, LAST_LEN + SHORT_LEN)));
    if (!env.src_synced[VOQ] || env.src_epoch[VOQ] != ((epoch + 2) & EPOCH_MASK))
      env.fail($sformatf("flow synced %0d on epoch %0d, expected epoch %0d", env.src_synced[VOQ],
                         env.src_epoch[VOQ], (epoch + 2) & EPOCH_MASK));

    env.finish();
    $finish;
  end

  initial begin
    #(10 * 30000);
    $fatal(1, "watchdog timeout");
  end

endmodule
