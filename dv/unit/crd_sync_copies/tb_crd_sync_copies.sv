// rsf_crd with duplicated and reordered sync requests, protocol model counterexample
module tb_crd_sync_copies;
  import crd_tb_pkg::*;

  localparam int CLASS = 1;
  localparam int START = 4090;
  localparam int FIRST_LEN = 6;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  crd_if bus (.clk(clk));
  crd_harness harness (.bus(bus));

  crd_env env;
  int base_seq;
  int synced_limit;
  int freed_now;
  logic [RSF_CTL_BODY_W-1:0] sync_old;
  logic [RSF_CTL_BODY_W-1:0] sync_new;

  function automatic logic [RSF_CTL_BODY_W-1:0] sync_request(int epoch);
    crd_msg m = new();
    m.req_valid[CLASS] = 1;
    m.req_sync[CLASS] = 1;
    m.req_epoch[CLASS] = epoch;
    m.req_next[CLASS] = START;
    m.req_end[CLASS] = seq_add(START, FIRST_LEN);
    m.req_backlog[CLASS] = FIRST_LEN;
    return m.pack();
  endfunction

  task automatic deliver(int offset, logic [RSF_CTL_BODY_W-1:0] payload, int cycles);
    env.inject(0, seq_add(base_seq, offset), payload);
    env.run(cycles);
  endtask

  task automatic expect_state(string step, int pulses, int epoch, int stale);
    if (env.sync_pulses != pulses)
      env.fail($sformatf("%s: %0d window syncs, expected %0d", step, env.sync_pulses, pulses));
    if (!env.syn_obs[CLASS]) env.fail($sformatf("%s: window %0d not synced", step, CLASS));
    if (env.win_epoch[CLASS] != epoch)
      env.fail($sformatf("%s: applied epoch %0d, expected %0d", step, env.win_epoch[CLASS], epoch));
    if (env.vif_limit(CLASS) != synced_limit)
      env.fail($sformatf("%s: limit %0d, expected %0d", step, env.vif_limit(CLASS), synced_limit));
    if (env.exp_stale != stale)
      env.fail($sformatf("%s: %0d stale control cells in the model, expected %0d", step, env.exp_stale,
                         stale));
    if (env.resyncs_seen != 0 || env.drop_syncs != 0)
      env.fail($sformatf("%s: %0d resyncs and %0d drop syncs", step, env.resyncs_seen, env.drop_syncs));
  endtask

  initial begin
    env = new(bus, "crd_sync_copies");
    env.ep_id = 1;
    env.ep_count = 2;
    env.peer_en = 16'h0003;
    env.rob_auto = 0;
    env.peers[0].auto_ctl = 0;
    env.reset_and_enable(10);
    env.run(env.quiet_len + 200);
    base_seq = 4093;

    // An idle unsynced flow sends a sync at epoch 7, loses its peer, and
    // sends the same next_seq again at epoch 0. Control sequences are
    // base, base + 1 for a second copy of the old sync, and base + 2.
    sync_old = sync_request(7);
    sync_new = sync_request(0);
    synced_limit = seq_add(START, (FIRST_LEN + RSF_GRANT_UNIT - 1) / RSF_GRANT_UNIT * RSF_GRANT_UNIT);

    deliver(0, sync_old, 400);
    expect_state("first sync", 1, 7, 0);

    // duplicate with the same control sequence
    deliver(0, sync_old, 200);
    expect_state("duplicate", 1, 7, 1);

    // newer session, same next_seq
    deliver(2, sync_new, 400);
    expect_state("newer copy", 2, 0, 1);

    // the old copy overtaken by the newer one
    deliver(1, sync_old, 200);
    expect_state("reordered copy", 2, 0, 2);

    // Data of the session has been freed when a repeat of the epoch 0 sync
    // arrives with a newer control sequence. It is a normal request with
    // next_seq behind freed and must not rewind the window.
    freed_now = seq_add(START, FIRST_LEN - 2);
    env.freed[CLASS] = freed_now;
    env.run(100);
    deliver(3, sync_new, 400);
    expect_state("late copy", 2, 0, 2);
    if (seq_dist(freed_now, env.vif_limit(CLASS)) >= RSF_SEQ_HALF)
      env.fail($sformatf("window limit %0d behind freed %0d", env.vif_limit(CLASS), freed_now));

    // a late copy of the old epoch with a stale control sequence
    deliver(1, sync_old, 200);
    expect_state("late old copy", 2, 0, 3);

    env.run(2 * env.refresh);
    env.finish();
    $finish;
  end

  initial begin
    #(10 * 30000);
    $fatal(1, "watchdog timeout");
  end

endmodule
