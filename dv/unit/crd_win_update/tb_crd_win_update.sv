// rsf_crd window updates toward rob, each one matched against a model of the destination windows
module tb_crd_win_update;
  import crd_tb_pkg::*;

  localparam int STEP_CYCLES = 1200;
  localparam int HEARTBEAT = 300;
  // normal cells from a peer are dropped for up to 9/16 of QUIET after its announcement
  localparam int HOLD_OFF = 700;

  `include "crd_bench.svh"
  `include "unit_end.svh"

  // kinds of owed update
  localparam int EXACT = 0;
  localparam int OPTIONAL = 1;
  localparam int UNITS = 2;

  // Destination windows as rob must see them, and the updates still owed
  class win_model;
    crd_env env;
    bit synced[RSF_NUM_WIN];
    int limit[RSF_NUM_WIN];
    int next[RSF_NUM_WIN];
    int freed[RSF_NUM_WIN];
    int pkt_end[RSF_NUM_WIN];
    int backlog[RSF_NUM_WIN];
    int epoch[RSF_NUM_WIN];
    bit parked[RSF_NUM_WIN];
    int parked_epoch[RSF_NUM_WIN];
    bit kept[RSF_NUM_WIN];
    // owed updates: exact, optional (a sync parked behind another), or a run of grant units
    int exp_kind[RSF_NUM_WIN][$];
    int exp_from[RSF_NUM_WIN][$];
    int exp_limit[RSF_NUM_WIN][$];
    int exp_next[RSF_NUM_WIN][$];
    bit exp_synced[RSF_NUM_WIN][$];
    bit exp_sync[RSF_NUM_WIN][$];
    int exp_drop[RSF_NUM_WIN][$];
    bit announced[RSF_NUM_WIN][SEQ_MASK+1];
    int updates;
    int syncs;
    int drops;
    int grant_lanes;

    function new(crd_env owner);
      env = owner;
      updates = 0;
      syncs = 0;
      drops = 0;
      grant_lanes = 0;
      for (int w = 0; w < RSF_NUM_WIN; w++) begin
        synced[w] = 0;
        limit[w] = 0;
        next[w] = 0;
        freed[w] = 0;
        pkt_end[w] = 0;
        backlog[w] = 0;
        epoch[w] = 0;
        parked[w] = 0;
        parked_epoch[w] = 0;
        kept[w] = 0;
        foreach (announced[w][k]) announced[w][k] = 0;
      end
    endfunction

    function void owe(int kind, int w, int new_limit, int new_next, bit new_synced, bit with_sync);
      exp_kind[w].push_back(kind);
      exp_from[w].push_back(limit[w]);
      exp_limit[w].push_back(new_limit);
      exp_next[w].push_back(new_next);
      exp_synced[w].push_back(new_synced);
      exp_sync[w].push_back(with_sync);
      limit[w] = new_limit;
      next[w] = new_next;
      synced[w] = new_synced;
    endfunction

    function void expect_update(int w, int new_limit, int new_next, bit new_synced, bit with_sync);
      owe(EXACT, w, new_limit, new_next, new_synced, with_sync);
    endfunction

    function int reserved();
      int total = 0;
      for (int w = 0; w < RSF_NUM_WIN; w++) if (synced[w]) total += seq_dist(freed[w], limit[w]);
      return total;
    endfunction

    // A completion grant to its exact limit, then extra units up to the queue end, the window
    // and the completion reserve. A visit can grant several units, so those are owed as one run.
    function void plan_grants(int w);
      int target;
      if (!synced[w] || parked[w]) return;
      if (seq_ahead(pkt_end[w], limit[w])) begin
        int units = (seq_dist(limit[w], pkt_end[w]) + RSF_GRANT_UNIT - 1) / RSF_GRANT_UNIT;
        target = seq_add(limit[w], units * RSF_GRANT_UNIT);
        if (seq_dist(freed[w], target) > RSF_WINDOW) return;
        expect_update(w, target, next[w], 1, 0);
      end
      target = limit[w];
      forever begin
        int step = seq_add(target, RSF_GRANT_UNIT);
        int others = reserved() - seq_dist(freed[w], limit[w]);
        if (!seq_ahead(seq_add(next[w], backlog[w]), target)) break;
        if (seq_dist(freed[w], step) > RSF_WINDOW) break;
        if (env.credit_space() - others - seq_dist(freed[w], step) < RSF_COMPL_RESERVE) break;
        target = step;
      end
      if (target != limit[w]) owe(UNITS, w, target, next[w], 1, 0);
    endfunction

    function void apply_sync(int w, int new_epoch, int new_next, int new_end, int new_backlog);
      expect_update(w, new_next, new_next, 1, 1);
      freed[w] = new_next;
      epoch[w] = new_epoch;
      pkt_end[w] = new_end;
      backlog[w] = new_backlog;
      parked[w] = 0;
      kept[w] = 0;
      plan_grants(w);
    endfunction

    // One request lane, by the table of the interface specification, "Sync epochs"
    function void request(int w, bit sync, int req_epoch, int req_next, int req_end, int req_backlog);
      if (sync && !synced[w] && kept[w] && req_epoch == epoch[w]) begin
        // a copy of the sync from before a peer loss is answered with a resync
      end else if (sync && (!synced[w] || req_epoch != epoch[w])) begin
        if (synced[w] && seq_dist(freed[w], req_next) <= seq_dist(freed[w], limit[w])) begin
          // deferred until freed reaches the request's next_seq
          parked[w] = 1;
          parked_epoch[w] = req_epoch;
          pkt_end[w] = req_end;
          backlog[w] = req_backlog;
          if (req_next != next[w]) expect_update(w, limit[w], req_next, 1, 0);
        end else begin
          // another sync still waiting for rob parks this one, which records next_seq first
          if (req_next != next[w]) owe(OPTIONAL, w, limit[w], req_next, synced[w], 0);
          apply_sync(w, req_epoch, req_next, req_end, req_backlog);
        end
      end else if (!synced[w] || (!sync && seq_ahead(req_next, limit[w]))) begin
        // answered with a resync, the window itself stays as it is
      end else begin
        if (req_next != next[w]) expect_update(w, limit[w], req_next, 1, 0);
        pkt_end[w] = req_end;
        backlog[w] = req_backlog;
        plan_grants(w);
      end
    endfunction

    function void free(int w, int seq);
      freed[w] = seq;
      if (parked[w] && freed[w] == next[w]) apply_sync(w, parked_epoch[w], next[w], pkt_end[w], backlog[w]);
      else plan_grants(w);
    endfunction

    // Restart or loss of a peer: its synced windows drop to unsynced and hand their reservation back.
    // After a loss a window keeps its epoch, and a restart forgets it.
    function void unsync_peer(int p, bit loss);
      for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
        int w = p * RSF_NUM_CLASSES + c;
        kept[w] = loss && (synced[w] || kept[w]);
        if (!synced[w]) continue;
        expect_update(w, limit[w], next[w], 0, 0);
        parked[w] = 0;
        if (freed[w] != limit[w]) exp_drop[w].push_back(limit[w]);
        freed[w] = limit[w];
      end
    endfunction

    function void drop_owed(int w);
      void'(exp_kind[w].pop_front());
      void'(exp_from[w].pop_front());
      void'(exp_limit[w].pop_front());
      void'(exp_next[w].pop_front());
      void'(exp_synced[w].pop_front());
      void'(exp_sync[w].pop_front());
    endfunction

    // Window updates and syncs toward rob in this cycle
    function void check_port(virtual crd_if vif);
      int sync_win = vif.crd_sync_valid ? int'(vif.crd_sync_win) : -1;
      bit sync_taken = 0;
      if (vif.crd_win_upd_valid) begin
        int w = int'(vif.crd_win_upd_win);
        int lim = int'(vif.crd_win_upd_limit);
        int nxt = int'(vif.crd_win_upd_src_next);
        bit syn = vif.crd_win_upd_synced;
        updates++;
        announced[w][lim] = 1;
        while (exp_kind[w].size() > 1 && exp_kind[w][0] == OPTIONAL &&
               !(lim == exp_limit[w][0] && nxt == exp_next[w][0] && syn == exp_synced[w][0]))
          drop_owed(w);
        if (exp_kind[w].size() == 0)
          env.fail($sformatf("window %0d update limit %0d src_next %0d synced %0d, none expected", w, lim,
                             nxt, syn));
        else if (exp_kind[w][0] == UNITS) begin
          int step = seq_dist(exp_from[w][0], lim);
          if (nxt != exp_next[w][0] || !syn || step == 0 || step % RSF_GRANT_UNIT != 0 ||
              step > seq_dist(exp_from[w][0], exp_limit[w][0]))
            env.fail($sformatf("window %0d update limit %0d src_next %0d synced %0d, expected units from %0d up to %0d src_next %0d",
                               w, lim, nxt, syn, exp_from[w][0], exp_limit[w][0], exp_next[w][0]));
          if (lim == exp_limit[w][0]) drop_owed(w);
          else exp_from[w][0] = lim;
        end else begin
          if (lim != exp_limit[w][0] || nxt != exp_next[w][0] || syn != exp_synced[w][0])
            env.fail($sformatf("window %0d update limit %0d src_next %0d synced %0d, expected %0d %0d %0d",
                               w, lim, nxt, syn, exp_limit[w][0], exp_next[w][0], exp_synced[w][0]));
          if (exp_sync[w][0]) begin
            if (sync_win != w || int'(vif.crd_sync_seq) != lim)
              env.fail($sformatf("window %0d synced to %0d without its sync to rob", w, lim));
            else syncs++;
            sync_taken = sync_win == w;
          end
          drop_owed(w);
        end
      end
      if (sync_win >= 0 && !sync_taken) begin
        int seq = int'(vif.crd_sync_seq);
        if (exp_drop[sync_win].size() == 0)
          env.fail($sformatf("sync of window %0d to %0d, none expected", sync_win, seq));
        else begin
          int e_seq = exp_drop[sync_win].pop_front();
          if (seq != e_seq)
            env.fail($sformatf("window %0d handed back at %0d, its limit is %0d", sync_win, seq, e_seq));
          drops++;
        end
      end
    endfunction

    // A grant leaves in a control cell only after rob has been told its limit.
    function void check_take(virtual crd_if vif);
      crd_msg m = new();
      int p = int'(vif.crd_ctl_peer);
      m.unpack(vif.crd_ctl_payload);
      for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
        int w = p * RSF_NUM_CLASSES + c;
        if (!m.gnt_valid[c] || m.gnt_resync[c]) continue;
        grant_lanes++;
        if (!announced[w][m.gnt_limit[c]])
          env.fail($sformatf("grant to %0d for window %0d sent to the peer but never to rob", m.gnt_limit[c],
                             w));
      end
    endfunction
  endclass

  crd_env env;
  win_model model;
  int peer_seq[RSF_NUM_EP];
  bit live[RSF_NUM_EP];
  int last_beat[RSF_NUM_EP];
  string test_name;
  bit resync_cases;
  bit lane_cases;

  task automatic send(int p, crd_msg m);
    env.inject(p, peer_seq[p], m.pack());
    peer_seq[p] = seq_add(peer_seq[p], 1);
    last_beat[p] = env.cycle;
    for (int c = 0; c < RSF_NUM_CLASSES; c++)
      if (m.req_valid[c])
        model.request(p * RSF_NUM_CLASSES + c, m.req_sync[c], m.req_epoch[c], m.req_next[c],
                      m.req_end[c], m.req_backlog[c]);
  endtask

  function automatic void lane(crd_msg m, int c, bit sync, int epoch, int next, int pkt_end,
                               int backlog);
    m.req_valid[c] = 1;
    m.req_sync[c] = sync;
    m.req_epoch[c] = epoch;
    m.req_next[c] = next;
    m.req_end[c] = pkt_end;
    m.req_backlog[c] = backlog;
  endfunction

  // one request lane from a peer in a control cell of its own
  task automatic request(int w, bit sync, int epoch, int next, int pkt_end, int backlog);
    crd_msg m = new();
    lane(m, w % RSF_NUM_CLASSES, sync, epoch, next, pkt_end, backlog);
    send(w / RSF_NUM_CLASSES, m);
  endtask

  task automatic free(int w, int seq);
    env.freed[w] = seq;
    model.free(w, seq);
  endtask

  // Run with empty control cells keeping the live peers known, checking every cycle
  task automatic settle(int cycles);
    repeat (cycles) begin
      env.run(1);
      model.check_port(bus);
      if (bus.spr_ctl_ready && bus.crd_ctl_valid) model.check_take(bus);
      for (int p = 0; p < RSF_NUM_EP; p++)
        if (live[p] && env.cycle - last_beat[p] >= HEARTBEAT) begin
          crd_msg m = new();
          send(p, m);
        end
    end
  endtask

  // A step ends with every update it caused seen on the port
  task automatic step_done(string what);
    for (int w = 0; w < RSF_NUM_WIN; w++) begin
      while (model.exp_kind[w].size() != 0) begin
        if (model.exp_kind[w][0] != OPTIONAL)
          env.fail($sformatf("%s: window %0d never sent limit %0d src_next %0d synced %0d", what, w,
                             model.exp_limit[w][0], model.exp_next[w][0], model.exp_synced[w][0]));
        model.drop_owed(w);
      end
      if (model.exp_drop[w].size() != 0)
        env.fail($sformatf("%s: window %0d never handed back at %0d", what, w, model.exp_drop[w][0]));
      model.exp_drop[w].delete();
      if (model.synced[w] && env.freed[w] != model.freed[w])
        env.fail($sformatf("%s: window %0d freed %0d at rob, model %0d", what, w, env.freed[w],
                           model.freed[w]));
    end
    $display("[%0d] %s: %0d updates so far", env.cycle, what, model.updates);
  endtask

  // A second test name adds the requests that are answered with a resync, and a
  // third adds those that change only the grant lane of a window on top.
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "crd_win_update";
    lane_cases = test_name == "crd_win_update_lane";
    resync_cases = lane_cases || test_name == "crd_win_update_resync";
    env = new(bus, test_name);
    model = new(env);
    env.ep_id = 1;
    env.ep_count = 3;
    env.peer_en = 16'h0007;
    env.class_mode = {RSF_MODE_SCHED, RSF_MODE_SCHED, RSF_MODE_BE, RSF_MODE_GC};
    env.refresh = 1024;
    env.rob_auto = 0;
    for (int p = 0; p < RSF_NUM_EP; p++) begin
      env.peers[p].auto_ctl = 0;
      peer_seq[p] = 100;
      live[p] = 0;
      last_beat[p] = 0;
    end
    env.reset_and_enable(10);
    settle(env.quiet_len + 200);
    live[0] = 1;
    live[2] = 1;

    // first syncs of windows 0 and 1 in one cell, window 0 just below the wrap
    begin
      automatic crd_msg m = new();
      lane(m, 0, 1, 5, 4060, 4070, 10);
      lane(m, 1, 1, 2, 100, 100, 0);
      send(0, m);
    end
    settle(STEP_CYCLES);
    step_done("first syncs");

    // copies of both syncs, which change nothing
    begin
      automatic crd_msg m = new();
      lane(m, 0, 1, 5, 4060, 4070, 10);
      lane(m, 1, 1, 2, 100, 100, 0);
      send(0, m);
    end
    settle(STEP_CYCLES / 2);
    step_done("sync copies");

    // a free alone moves nothing rob is told of
    free(0, 4070);
    settle(STEP_CYCLES / 2);
    step_done("free without demand");

    // new head packet and backlog: next_seq, the completion grant over the wrap, then units up to the window
    request(0, 0, 5, 4070, 4090, 60);
    settle(STEP_CYCLES);
    step_done("completion and extra grants");

    // more backlog against a full window, then frees let three more units through
    request(0, 0, 5, 4070, 4090, 200);
    settle(STEP_CYCLES / 2);
    step_done("window full");
    free(0, 4080);
    settle(STEP_CYCLES);
    step_done("units after a free");

    // a grant with no change of next_seq
    request(1, 0, 2, 100, 132, 32);
    settle(STEP_CYCLES);
    step_done("completion grant only");

    // next_seq beyond the limit is answered with a resync and leaves the window alone
    if (resync_cases) begin
      request(1, 0, 2, 140, 150, 10);
      settle(STEP_CYCLES);
      step_done("next_seq beyond the limit");
    end

    // The resync answer takes another epoch and then the old one again. Only
    // the lane changes, so rob hears nothing.
    if (lane_cases) begin
      request(1, 0, 3, 145, 150, 5);
      settle(STEP_CYCLES / 2);
      step_done("resync of another epoch");
      request(1, 0, 2, 140, 150, 10);
      settle(STEP_CYCLES / 2);
      step_done("resync of the old epoch");
    end

    // Window 0 gives its demand up, and a sync with a new epoch inside
    // [freed, limit] waits until freed reaches its next_seq.
    request(0, 0, 5, 4080, 4080, 0);
    settle(STEP_CYCLES / 2);
    step_done("demand gone");
    request(0, 1, 6, 4090, 4090, 0);
    settle(300);
    step_done("deferred sync");
    free(0, 4085);
    settle(300);
    step_done("free short of the deferred sync");
    free(0, 4090);
    settle(STEP_CYCLES);
    step_done("deferred sync applied");

    // a new epoch beyond the limit is applied at once
    request(1, 1, 3, 600, 610, 10);
    settle(STEP_CYCLES);
    step_done("sync with a new epoch");

    // restart announcement: both windows unsynced, window 1 hands its reservation back
    begin
      automatic crd_msg m = new();
      m.restart = 1;
      live[0] = 0;
      env.inject(0, peer_seq[0], m.pack());
      peer_seq[0] = seq_add(peer_seq[0], 1);
      model.unsync_peer(0, 0);
    end
    settle(HOLD_OFF);
    step_done("restart");
    live[0] = 1;

    // the restarted peer syncs window 0 again, and a normal request for the unsynced window 1 gets a resync
    request(0, 1, 1, 10, 20, 20);
    settle(STEP_CYCLES);
    if (resync_cases) begin
      request(1, 0, 4, 0, 0, 0);
      settle(STEP_CYCLES / 2);
    end
    step_done("sync after the restart");

    // unsynced window 1 answered with resyncs of two more epochs, the last one twice
    if (lane_cases) begin
      request(1, 0, 5, 600, 610, 10);
      settle(STEP_CYCLES / 2);
      request(1, 0, 6, 0, 0, 0);
      settle(STEP_CYCLES / 2);
      request(1, 0, 6, 0, 0, 0);
      settle(STEP_CYCLES / 2);
      step_done("resyncs of the unsynced window");
    end

    // two windows of peer 2 in one cell, then its silence until it is lost
    begin
      automatic crd_msg m = new();
      lane(m, 0, 1, 0, 2000, 2005, 5);
      lane(m, 1, 1, 7, 3000, 3000, 0);
      send(2, m);
    end
    settle(STEP_CYCLES);
    step_done("syncs of peer 2");
    live[2] = 0;
    model.unsync_peer(2, 1);
    for (int k = 0; k < 8 * env.refresh && !bus.crd_peer_lost[2]; k++) settle(1);
    if (!bus.crd_peer_lost[2]) env.fail("peer 2 never lost");
    settle(STEP_CYCLES);
    step_done("loss of peer 2");

    // Peer 2 comes back without a restart and repeats its old syncs, which the
    // kept epochs refuse. A sync of a new epoch then applies.
    if (lane_cases) begin
      live[2] = 1;
      begin
        automatic crd_msg m = new();
        lane(m, 0, 1, 0, 2000, 2005, 5);
        lane(m, 1, 1, 7, 3000, 3000, 0);
        send(2, m);
      end
      settle(STEP_CYCLES / 2);
      request(9, 1, 7, 3000, 3000, 0);
      settle(STEP_CYCLES / 2);
      step_done("old syncs after the loss");
      request(8, 1, 1, 2005, 2010, 5);
      settle(STEP_CYCLES);
      step_done("new sync after the loss");
    end

    $display("%s: %0d window updates matched, %0d with their sync, %0d hand-backs, %0d grant lanes checked",
             test_name, model.updates, model.syncs, model.drops, model.grant_lanes);
    if (model.updates < 20) env.fail($sformatf("only %0d window updates", model.updates));
    env.finish();
    $finish;
  end

  initial watchdog(40000);

endmodule
