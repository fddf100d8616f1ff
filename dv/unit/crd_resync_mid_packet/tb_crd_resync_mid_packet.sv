// rsf_crd losing a flow's sync in the middle of a packet, protocol model counterexample
module tb_crd_resync_mid_packet;
  import crd_tb_pkg::*;

  localparam int VOQ = 0;
  localparam int LONG_LEN = 16;
  localparam int SHORT_LEN = 4;
  localparam int WIN = 2;
  localparam int WIN_START = 100;
  localparam int WIN_LEN = 8;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  crd_if bus (.clk(clk));
  crd_harness harness (.bus(bus));

  crd_env env;
  int peer_seq;
  int epoch_old;
  int epoch_new;
  int start;
  int mark;
  int waited;
  int pulses;
  bit found;
  int sync_cycle;
  int finish_cycle;
  int resync_cycle;
  crd_msg taken;

  task automatic inject_msg(crd_msg m);
    env.inject(0, peer_seq, m.pack());
    peer_seq = seq_add(peer_seq, 1);
    env.run(1);
  endtask

  task automatic grant(int c, bit resync, int epoch, int limit);
    crd_msg m = new();
    m.gnt_valid[c] = 1;
    m.gnt_resync[c] = resync;
    m.gnt_epoch[c] = epoch;
    m.gnt_limit[c] = limit;
    inject_msg(m);
  endtask

  task automatic request(int c, bit sync, int epoch, int next, int pkt_end, int backlog);
    crd_msg m = new();
    m.req_valid[c] = 1;
    m.req_sync[c] = sync;
    m.req_epoch[c] = epoch;
    m.req_next[c] = next;
    m.req_end[c] = pkt_end;
    m.req_backlog[c] = backlog;
    inject_msg(m);
  endtask

  initial begin
    env = new(bus, "crd_resync_mid_packet");
    env.ep_id = 1;
    env.ep_count = 2;
    env.peer_en = 16'h0003;
    env.rob_auto = 0;
    env.peers[0].auto_ctl = 0;
    env.hold_peer[0] = 1;
    env.spray_min = 24;
    env.spray_max = 24;
    env.reset_and_enable(10);
    env.run(env.quiet_len + 200);
    peer_seq = 50;

    // Source role: a long packet followed by a short one on VOQ 0
    env.add_packet(VOQ, LONG_LEN);
    env.add_packet(VOQ, SHORT_LEN);
    waited = 0;
    while (env.src_epoch[VOQ] < 0 && waited < 2 * env.refresh + 500) begin
      env.run(1);
      waited++;
    end
    if (env.src_epoch[VOQ] < 0) env.fail("no sync request for VOQ 0");
    epoch_old = env.src_epoch[VOQ] < 0 ? 0 : env.src_epoch[VOQ];
    epoch_new = (epoch_old + 1) & EPOCH_MASK;
    start = env.ns[VOQ];
    grant(VOQ, 0, epoch_old, seq_add(start, LONG_LEN + SHORT_LEN));

    // resync echoing the current epoch with half the packet still to go
    waited = 0;
    while (!(env.spray_voq == VOQ && env.spray_left <= LONG_LEN / 2) && waited < 2000) begin
      env.run(1);
      waited++;
    end
    if (env.spray_voq != VOQ) env.fail("the long packet never started");
    mark = env.held.size();
    grant(VOQ, 1, epoch_old, 0);
    resync_cycle = env.cycle;

    // The new sync must wait for the last cell of the long packet and report
    // its end under the next epoch. The short packet must wait for a grant of
    // that epoch.
    waited = 0;
    found = 0;
    finish_cycle = -1;
    while (!found && waited < 2 * env.refresh + 1000) begin
      env.run(1);
      waited++;
      if (finish_cycle < 0 && env.pkts_sent == 1) finish_cycle = env.cycle;
      while (!found && mark < env.held.size()) begin
        taken = new();
        taken.unpack(env.held[mark].payload);
        mark++;
        if (taken.req_valid[VOQ] && taken.req_sync[VOQ]) begin
          found = 1;
          sync_cycle = env.held[mark-1].due;
          if (taken.req_epoch[VOQ] != epoch_new)
            env.fail($sformatf("sync after the resync has epoch %0d, expected %0d", taken.req_epoch[VOQ],
                               epoch_new));
          if (taken.req_next[VOQ] != seq_add(start, LONG_LEN))
            env.fail($sformatf("sync after the resync reports next_seq %0d, packet ends at %0d",
                               taken.req_next[VOQ], seq_add(start, LONG_LEN)));
        end
      end
    end
    if (!found) env.fail("no sync request after the resync");
    while (finish_cycle < 0 && waited < 4000) begin
      env.run(1);
      waited++;
      if (env.pkts_sent == 1) finish_cycle = env.cycle;
    end
    if (found && (finish_cycle < 0 || sync_cycle < finish_cycle))
      env.fail($sformatf("resync in cycle %0d, new sync taken in cycle %0d before the last cell in cycle %0d",
                         resync_cycle, sync_cycle, finish_cycle));
    env.run(env.refresh);
    if (env.pkts_sent != 1)
      env.fail($sformatf("%0d packets sent before the new session was granted, expected 1", env.pkts_sent));
    grant(VOQ, 0, epoch_new, seq_add(start, LONG_LEN + SHORT_LEN));
    env.run(600);
    if (env.pkts_sent != 2) env.fail("short packet not sent on the grant of the new session");

    // Destination role: the peer's flow holds one grant unit past its 8-cell
    // packet when it loses its sync. It finishes the packet and syncs at the
    // packet end while four of its cells are still in flight.
    request(WIN, 1, 3, WIN_START, seq_add(WIN_START, WIN_LEN), WIN_LEN + RSF_GRANT_UNIT);
    env.run(600);
    if (env.vif_limit(WIN) != seq_add(WIN_START, WIN_LEN + RSF_GRANT_UNIT))
      env.fail($sformatf("window %0d limit %0d, expected %0d", WIN, env.vif_limit(WIN),
                         seq_add(WIN_START, WIN_LEN + RSF_GRANT_UNIT)));
    env.freed[WIN] = seq_add(WIN_START, WIN_LEN / 2);
    env.run(100);
    pulses = env.sync_pulses;
    request(WIN, 1, 4, seq_add(WIN_START, WIN_LEN), seq_add(WIN_START, WIN_LEN + SHORT_LEN), SHORT_LEN);
    env.run(400);
    if (env.sync_pulses != pulses) env.fail("sync applied with cells of the old session in flight");
    if (!env.syn_obs[WIN] || env.vif_limit(WIN) != seq_add(WIN_START, WIN_LEN + RSF_GRANT_UNIT))
      env.fail($sformatf("window %0d synced %0d limit %0d while the sync waits", WIN, env.syn_obs[WIN],
                         env.vif_limit(WIN)));
    env.freed[WIN] = seq_add(WIN_START, WIN_LEN);
    env.run(600);
    if (env.sync_pulses != pulses + 1) env.fail("sync not applied once freed reached its next_seq");
    if (env.vif_limit(WIN) != seq_add(WIN_START, WIN_LEN + SHORT_LEN))
      env.fail($sformatf("window %0d limit %0d after the new sync, expected %0d", WIN, env.vif_limit(WIN),
                         seq_add(WIN_START, WIN_LEN + SHORT_LEN)));

    env.finish();
    $finish;
  end

  initial begin
    #(10 * 30000);
    $fatal(1, "watchdog timeout");
  end

endmodule
