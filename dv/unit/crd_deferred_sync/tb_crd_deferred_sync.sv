// rsf_crd holding a sync request back until the cells before it have left rob
module tb_crd_deferred_sync;
  import crd_tb_pkg::*;

  localparam int WIN = 0;
  localparam int OTHER = 1;
  localparam int START = 4000;
  localparam int FIRST_LEN = 16;
  localparam int ACK_DELAY = 150;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  crd_if bus (.clk(clk));
  crd_harness harness (.bus(bus));

  crd_env env;
  int peer_seq;
  int limit;
  int next;
  int pulses;
  int win_syncs;
  int sync_cycle;
  int sync_seq;
  int ack_cycle;
  int free_cycle;
  int waited;
  bit delay_ack;

  task automatic request(int c, bit sync, int epoch, int next_seq, int pkt_end, int backlog);
    crd_msg m = new();
    m.req_valid[c] = 1;
    m.req_sync[c] = sync;
    m.req_epoch[c] = epoch;
    m.req_next[c] = next_seq;
    m.req_end[c] = pkt_end;
    m.req_backlog[c] = backlog;
    env.inject(0, peer_seq, m.pack());
    peer_seq = seq_add(peer_seq, 1);
    step();
  endtask

  // One cycle, noting the first sync of the window and the answer to a delayed one
  task automatic step();
    env.run(1);
    if (bus.crd_sync_valid && env.verbose)
      $display("[%0d] sync of window %0d to %0d, window update %0d for %0d limit %0d synced %0d", env.cycle,
               bus.crd_sync_win, bus.crd_sync_seq, bus.crd_win_upd_valid, bus.crd_win_upd_win,
               bus.crd_win_upd_limit, bus.crd_win_upd_synced);
    if (bus.crd_sync_valid && int'(bus.crd_sync_win) == WIN) win_syncs++;
    if (bus.crd_sync_valid && int'(bus.crd_sync_win) == WIN && sync_cycle < 0) begin
      sync_cycle = env.cycle;
      sync_seq = int'(bus.crd_sync_seq);
      if (env.freed_sent[WIN] != sync_seq)
        env.fail($sformatf("window %0d synced to %0d while rob had freed only up to %0d", WIN, sync_seq,
                           env.freed_sent[WIN]));
    end
    if (bus.crd_sync_valid && int'(bus.crd_sync_win) == OTHER && delay_ack) begin
      env.ack_due = env.cycle + ACK_DELAY;
      ack_cycle = env.ack_due;
      delay_ack = 0;
    end
  endtask

  task automatic run_steps(int cycles);
    repeat (cycles) step();
  endtask

  // the parked sync must stay parked while rob still holds cells before it
  task automatic expect_parked(string step_name, int cycles, int parked_next);
    pulses = win_syncs;
    sync_cycle = -1;
    run_steps(cycles);
    if (sync_cycle >= 0)
      env.fail($sformatf("%s: window %0d synced to %0d with freed at %0d", step_name, WIN, sync_seq,
                         env.freed[WIN]));
    if (!env.syn_obs[WIN] || env.vif_limit(WIN) != limit)
      env.fail($sformatf("%s: window %0d synced %0d limit %0d while the sync waits, expected limit %0d",
                         step_name, WIN, env.syn_obs[WIN], env.vif_limit(WIN), limit));
    if (env.next_obs[WIN] != parked_next)
      env.fail($sformatf("%s: rob's next_seq of window %0d is %0d, the waiting sync reported %0d",
                         step_name, WIN, env.next_obs[WIN], parked_next));
  endtask

  // the sync applies once, at the request's next_seq, with nothing left in rob
  task automatic expect_applied(string step_name, int bound, int sync_next);
    waited = 0;
    while (sync_cycle < 0 && waited < bound) begin
      step();
      waited++;
    end
    if (sync_cycle < 0) env.fail($sformatf("%s: sync not applied within %0d cycles", step_name, bound));
    else if (sync_seq != sync_next)
      env.fail($sformatf("%s: window synced to %0d, request carried %0d", step_name, sync_seq, sync_next));
    run_steps(400);
    if (win_syncs != pulses + 1)
      env.fail($sformatf("%s: %0d syncs of the window, expected one", step_name, win_syncs - pulses));
    if (env.drain != 0 || env.drop_syncs != 0)
      env.fail($sformatf("%s: %0d cells draining, %0d drop syncs", step_name, env.drain, env.drop_syncs));
  endtask

  initial begin
    env = new(bus, "crd_deferred_sync");
    env.ep_id = 1;
    env.ep_count = 2;
    env.peer_en = 16'h0003;
    env.rob_auto = 0;
    env.peers[0].auto_ctl = 0;
    env.hold_peer[0] = 1;
    sync_cycle = -1;
    win_syncs = 0;
    delay_ack = 0;
    env.reset_and_enable(10);
    env.run(env.quiet_len + 200);
    peer_seq = 10;

    // A synced window with a 16-cell packet and more behind it
    request(WIN, 1, 2, START, seq_add(START, FIRST_LEN), 3 * FIRST_LEN);
    run_steps(600);
    limit = env.vif_limit(WIN);
    if (!env.syn_obs[WIN] || seq_dist(START, limit) < FIRST_LEN || seq_dist(START, limit) > RSF_WINDOW)
      env.fail($sformatf("window %0d synced %0d limit %0d after the first sync", WIN, env.syn_obs[WIN], limit));

    // The source resyncs after 12 cells, and only 2 of them have left rob.
    env.freed[WIN] = seq_add(START, 2);
    run_steps(50);
    next = seq_add(START, 12);
    request(WIN, 1, 3, next, seq_add(next, 4), 4);
    expect_parked("middle of the window", 300, next);

    // a newer copy of the same sync request
    request(WIN, 1, 3, next, seq_add(next, 4), 4);
    expect_parked("copy of the request", 200, next);

    // freed moves up to one cell short
    env.freed[WIN] = seq_add(START, 6);
    expect_parked("freed at 6", 100, next);
    env.freed[WIN] = seq_add(next, -1);
    expect_parked("freed one short", 200, next);

    env.freed[WIN] = next;
    expect_applied("freed reached next_seq", 200, next);
    if (env.win_epoch[WIN] != 3) env.fail("window not on epoch 3 after the sync");
    limit = env.vif_limit(WIN);
    if (seq_dist(next, limit) < 4 || seq_dist(next, limit) > RSF_WINDOW)
      env.fail($sformatf("window %0d limit %0d after the sync at %0d", WIN, limit, next));

    // The source uses all its credit and resyncs at the limit while another
    // window's sync waits for rob's answer.
    env.freed[WIN] = seq_add(next, 1);
    run_steps(50);
    request(WIN, 1, 4, limit, seq_add(limit, 8), 8);
    next = limit;
    expect_parked("sync at the limit", 300, next);
    delay_ack = 1;
    ack_cycle = -1;
    request(OTHER, 1, 6, 200, 204, 4);
    waited = 0;
    while (ack_cycle < 0 && waited < 200) begin
      step();
      waited++;
    end
    if (ack_cycle < 0) env.fail($sformatf("window %0d never synced", OTHER));
    env.freed[WIN] = next;
    free_cycle = env.cycle;
    expect_applied("freed reached the limit", ACK_DELAY + 200, next);
    if (sync_cycle >= 0 && ack_cycle >= 0 && sync_cycle <= ack_cycle)
      env.fail($sformatf("window %0d synced in cycle %0d before rob answered window %0d in cycle %0d", WIN,
                         sync_cycle, OTHER, ack_cycle));

    // A sync whose next_seq equals freed has nothing to wait for.
    limit = env.vif_limit(WIN);
    next = seq_add(env.freed[WIN], 0);
    run_steps(100);
    pulses = win_syncs;
    sync_cycle = -1;
    request(WIN, 1, 5, next, seq_add(next, 2), 2);
    expect_applied("next_seq at freed", 100, next);

    env.run(2 * env.refresh);
    env.finish();
    $finish;
  end

  initial begin
    #(10 * 30000);
    $fatal(1, "watchdog timeout");
  end

endmodule
