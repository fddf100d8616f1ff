// rsf_crd dropping grants and requests of its previous life during its quiet period
module tb_crd_quiet_drops_old;
  import crd_tb_pkg::*;

  localparam int VOQ = 0;
  localparam int WIN = 1;
  localparam int PKT_LEN = 6;
  localparam int OLD_WIN_START = 300;
  localparam int OLD_WIN_EPOCH = 2;
  localparam int STRAY_START = 1500;
  localparam int STRAY_EPOCH = 6;
  localparam int PROCESS = 40;

  `include "crd_bench.svh"
  `include "unit_end.svh"

  crd_env env;
  int prior_errors;
  int peer_seq;
  int mark;
  int old_limit;
  int waited;
  int first_sync;
  int new_epoch;
  int quiet_cycles;
  bit watch_quiet;
  int win_synced_quiet;
  int sent_mark;
  int stray_syncs;

  int req_cycle[$];
  bit req_sync[$];
  int req_epoch[$];
  int req_next[$];

  function automatic void setup(string name);
    env = new(bus, name);
    env.ep_id = 1;
    env.ep_count = 2;
    env.peer_en = 16'h0003;
    env.refresh = 512;
    env.rob_auto = 0;
    env.quiet_drop = 1;
    env.peers[0].auto_ctl = 0;
    env.hold_peer[0] = 1;
    mark = 0;
    req_cycle.delete();
    req_sync.delete();
    req_epoch.delete();
    req_next.delete();
  endfunction

  task automatic inject_msg(crd_msg m);
    env.inject(0, peer_seq, m.pack());
    peer_seq = seq_add(peer_seq, 1);
    step();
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
      end
      mark++;
    end
    if (watch_quiet && bus.crd_win_upd_valid && int'(bus.crd_win_upd_win) == WIN && bus.crd_win_upd_synced)
      win_synced_quiet++;
    if (bus.crd_sync_valid && int'(bus.crd_sync_win) == WIN && int'(bus.crd_sync_seq) == STRAY_START)
      stray_syncs++;
  endtask

  task automatic run_steps(int cycles);
    repeat (cycles) step();
  endtask

  // A synced flow and window of the old life, each with a grant of credit
  task automatic old_life();
    crd_msg m;
    env.add_packet(VOQ, PKT_LEN);
    waited = 0;
    while (env.src_epoch[VOQ] < 0 && waited < 2 * env.refresh) begin
      step();
      waited++;
    end
    if (env.src_epoch[VOQ] < 0) $fatal(1, "no sync request for VOQ 0 in the old life");
    old_limit = seq_add(env.ns[VOQ], RSF_WINDOW);
    m = new();
    m.gnt_valid[VOQ] = 1;
    m.gnt_epoch[VOQ] = env.src_epoch[VOQ];
    m.gnt_limit[VOQ] = old_limit;
    m.req_valid[WIN] = 1;
    m.req_sync[WIN] = 1;
    m.req_epoch[WIN] = OLD_WIN_EPOCH;
    m.req_next[WIN] = OLD_WIN_START;
    m.req_end[WIN] = seq_add(OLD_WIN_START, 8);
    m.req_backlog[WIN] = 8;
    inject_msg(m);
    run_steps(600);
    if (env.pkts_sent != 1 || !env.src_synced[VOQ])
      env.fail($sformatf("old life: flow synced %0d with %0d packets sent", env.src_synced[VOQ], env.pkts_sent));
    if (!env.syn_obs[WIN]) env.fail("old life: window not synced");
  endtask

  // Grants of every epoch for every class, and a sync request of a new epoch,
  // all sent before the restart and arriving while the unit is quiet.
  task automatic old_messages();
    for (int epoch = 0; epoch <= EPOCH_MASK; epoch++) begin
      crd_msg m = new();
      for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
        m.gnt_valid[c] = 1;
        m.gnt_epoch[c] = epoch;
        m.gnt_limit[c] = old_limit;
      end
      if (epoch == 3) begin
        m.req_valid[WIN] = 1;
        m.req_sync[WIN] = 1;
        m.req_epoch[WIN] = STRAY_EPOCH;
        m.req_next[WIN] = STRAY_START;
        m.req_end[WIN] = seq_add(STRAY_START, 8);
        m.req_backlog[WIN] = 8;
      end
      if (!bus.crd_quiet) env.fail("test error: old message sent after the quiet period");
      inject_msg(m);
      run_steps(60);
    end
  endtask

  // The restarted unit must ask for a new sync, and only a grant of its new epoch restarts the flow.
  task automatic after_quiet(string life);
    waited = 0;
    while (env.quiet_end < 0 && waited < 3 * env.quiet_len) begin
      step();
      waited++;
    end
    if (env.quiet_end < 0) $fatal(1, "%s: quiet period never ended", life);
    watch_quiet = 0;
    if (win_synced_quiet != 0)
      env.fail($sformatf("%s: window %0d synced by a message of the old life in the quiet period", life, WIN));

    first_sync = -1;
    waited = 0;
    while (first_sync < 0 && waited < 2 * env.refresh) begin
      step();
      waited++;
      foreach (req_cycle[k])
        if (first_sync < 0 && req_cycle[k] >= env.quiet_end) first_sync = k;
    end
    if (first_sync < 0) $fatal(1, "%s: no request for VOQ 0 after the quiet period", life);
    run_steps(env.refresh);
    for (int k = first_sync; k < req_cycle.size(); k++)
      if (!req_sync[k] || req_epoch[k] != req_epoch[first_sync])
        env.fail($sformatf("%s: request in cycle %0d has sync %0d epoch %0d before any grant, expected sync requests of epoch %0d",
                           life, req_cycle[k], req_sync[k], req_epoch[k], req_epoch[first_sync]));
    if (env.pkts_sent != sent_mark)
      env.fail($sformatf("%s: %0d packets sent before the new session was granted", life,
                         env.pkts_sent - sent_mark));
    if (stray_syncs != 0) env.fail($sformatf("%s: window %0d synced to the old request", life, WIN));

    // the flow resumes on the grant of its new epoch
    new_epoch = req_epoch[first_sync];
    env.ns[VOQ] = req_next[first_sync];
    begin
      crd_msg m = new();
      m.gnt_valid[VOQ] = 1;
      m.gnt_epoch[VOQ] = new_epoch;
      m.gnt_limit[VOQ] = seq_add(req_next[first_sync], 2 * PKT_LEN);
      inject_msg(m);
    end
    run_steps(600);
    if (!env.src_synced[VOQ] || env.pkts[VOQ].size() != 0)
      env.fail($sformatf("%s: flow synced %0d with %0d packets left after the grant of epoch %0d", life,
                         env.src_synced[VOQ], env.pkts[VOQ].size(), new_epoch));
  endtask

  // Disable and enable: registers and VOQ fields stay, every flow and window
  // is unsynced. The window of the old life may still reserve credit.
  task automatic disable_life(string life, int window_epoch, bit keep_reserved);
    crd_msg m = new();
    m.req_valid[WIN] = 1;
    m.req_sync[WIN] = 1;
    m.req_epoch[WIN] = window_epoch;
    m.req_next[WIN] = OLD_WIN_START;
    m.req_end[WIN] = seq_add(OLD_WIN_START, 8);
    m.req_backlog[WIN] = 8;
    inject_msg(m);
    run_steps(600);
    if (!env.syn_obs[WIN] || env.win_epoch[WIN] != window_epoch)
      env.fail($sformatf("%s: window not synced in the old life", life));
    if (!keep_reserved) begin
      env.freed[WIN] = env.vif_limit(WIN);
      run_steps(100);
    end
    old_limit = seq_add(env.ns[VOQ], RSF_WINDOW);

    bus.csr_enable = 0;
    env.enabled = 0;
    for (int v = 0; v < RSF_NUM_VOQ; v++) begin
      env.src_synced[v] = 0;
      env.src_epoch[v] = -1;
      env.src_old_epoch[v] = -1;
      env.src_event[v] = env.cycle;
    end
    for (int w = 0; w < RSF_NUM_WIN; w++) begin
      env.win_applied[w] = 0;
      env.win_kept[w] = 0;
      env.win_event[w] = env.cycle;
      env.exp_sync_seq[w].delete();
      env.exp_sync_due[w].delete();
      env.exp_echo_due[w] = -1;
      env.exp_resync_due[w] = -1;
      env.resync_ok_epoch[w] = -1;
    end
    run_steps(200);
    bus.csr_enable = 1;
    env.enabled = 1;
    env.enable_cycle = env.cycle + 1;
    env.quiet_end = -1;
    watch_quiet = 1;
    sent_mark = env.pkts_sent;
    env.add_packet(VOQ, PKT_LEN);
    run_steps(20);
    old_messages();
    after_quiet(life);
  endtask

  initial begin
    watch_quiet = 0;
    win_synced_quiet = 0;
    stray_syncs = 0;

    setup("crd_quiet_drops_old");
    env.reset_and_enable(10);
    env.run(env.quiet_len + 200);
    peer_seq = 40;
    old_life();

    // Reset: a new model of the unit, and the peer's control sequence goes on.
    env.final_checks();
    prior_errors = env.errors;
    setup("crd_quiet_drops_old");
    env.reset_and_enable(10);
    watch_quiet = 1;
    sent_mark = 0;
    env.add_packet(VOQ, PKT_LEN);
    run_steps(20);
    old_messages();
    after_quiet("reset");

    disable_life("disable", 4, 0);
    disable_life("disable with a reservation", 5, 1);

    env.errors += prior_errors;
    env.finish();
    $finish;
  end

  initial watchdog(40000);

endmodule
