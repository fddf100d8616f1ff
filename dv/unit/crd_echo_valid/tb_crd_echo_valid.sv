// rsf_crd echo valid bit, sent and received, across a disable
module tb_crd_echo_valid;
  import crd_tb_pkg::*;

  localparam int PEER = 0;
  localparam int OTHER = 2;
  localparam int PEER_EPOCH = 5;
  localparam int UPDATE_WAIT = 40;

  `include "crd_bench.svh"
  `include "unit_end.svh"

  crd_env env;
  int peer_seq;
  int mark;

  // Echo fields of every unit cell held for a peer, in take order
  int sent_peer[$];
  bit sent_restart[$];
  bit sent_valid[$];
  int sent_echo[$];

  task automatic step();
    env.run(1);
    while (mark < env.held.size()) begin
      crd_msg m = new();
      m.unpack(env.held[mark].payload);
      sent_peer.push_back(env.held[mark].peer);
      sent_restart.push_back(m.restart);
      sent_valid.push_back(m.echo_valid);
      sent_echo.push_back(m.echo_epoch);
      mark++;
    end
  endtask

  task automatic run_steps(int cycles);
    repeat (cycles) step();
  endtask

  // Wait for the next unit cell to a peer and return its echo fields
  task automatic next_cell(int peer, string what, output bit valid, output int echo);
    int first = sent_peer.size();
    int waited = 0;
    int found = -1;
    while (found < 0 && waited < 2 * env.refresh) begin
      step();
      waited++;
      for (int k = first; k < sent_peer.size(); k++) if (found < 0 && sent_peer[k] == peer) found = k;
    end
    if (found < 0) $fatal(1, "%s: no control cell to peer %0d", what, peer);
    valid = sent_valid[found];
    echo  = sent_echo[found];
  endtask

  // Deliver one control cell from PEER and return the peer update it causes
  task automatic deliver(crd_msg m, string what, output bit echoed, output logic [3:0] open);
    int waited = 0;
    bit seen = 0;
    env.inject(PEER, peer_seq, m.pack());
    peer_seq = seq_add(peer_seq, 1);
    while (!seen && waited < UPDATE_WAIT) begin
      step();
      waited++;
      if (bus.crd_peer_upd_valid && int'(bus.crd_peer_upd_peer) == PEER) begin
        seen = 1;
        echoed = bus.crd_peer_upd_echoed;
        open = bus.crd_peer_upd_open;
      end
    end
    if (!seen) $fatal(1, "%s: the cell from peer %0d was not accepted", what, PEER);
  endtask

  function automatic crd_msg peer_cell(bit restart, bit valid, int echo);
    crd_msg m = new();
    m.restart = restart;
    m.mask_epoch = PEER_EPOCH;
    m.echo_valid = valid;
    m.echo_epoch = echo;
    return m;
  endfunction

  function automatic void expect_update(string what, bit echoed, logic [3:0] open, bit echoed_exp,
                                        logic [3:0] open_exp);
    if (echoed != echoed_exp || open != open_exp)
      env.fail($sformatf("%s: update with echo match %0d and open planes %b, expected %0d and %b", what,
                         echoed, open, echoed_exp, open_exp));
  endfunction

  // Every cell held so far for a peer that the unit has not heard from must
  // carry the echo without its valid bit.
  function automatic void expect_unheard(int peer, int from, string what);
    int count = 0;
    for (int k = from; k < sent_peer.size(); k++)
      if (sent_peer[k] == peer) begin
        count++;
        if (sent_valid[k])
          env.fail($sformatf("%s: cell %0d to peer %0d has a valid echo %0d", what, k, peer, sent_echo[k]));
      end
    if (count == 0) env.fail($sformatf("%s: no cell to peer %0d to check", what, peer));
  endfunction

  task automatic wait_quiet_end(string what);
    int waited = 0;
    while (env.quiet_end < 0 && waited < 3 * env.quiet_len) begin
      step();
      waited++;
    end
    if (env.quiet_end < 0) $fatal(1, "%s: quiet period never ended", what);
  endtask

  initial begin
    bit echoed;
    bit valid;
    int echo;
    int epoch;
    int from;
    logic [3:0] open;

    env = new(bus, "crd_echo_valid");
    env.ep_id = 1;
    env.ep_count = 3;
    env.peer_en = 16'h0007;
    env.refresh = 512;
    env.rob_auto = 0;
    env.quiet_drop = 1;
    for (int p = 0; p < RSF_NUM_EP; p++) begin
      env.peers[p].auto_ctl = 0;
      env.hold_peer[p] = 1;
    end
    peer_seq = 100;
    mark = 0;

    // after reset nothing is heard from either peer
    env.reset_and_enable(10);
    wait_quiet_end("reset");
    run_steps(env.refresh + 200);
    expect_unheard(PEER, 0, "after reset");
    expect_unheard(OTHER, 0, "after reset");

    // A's echo before it heard from us, equal to our epoch
    epoch = env.mask_epoch_model;
    deliver(peer_cell(0, 0, epoch), "echo without valid bit", echoed, open);
    expect_update("echo without valid bit", echoed, open, 0, 4'b0000);

    // the unit now echoes the peer's epoch as valid, and still not to the other peer
    from = sent_peer.size();
    next_cell(PEER, "echo after the first cell", valid, echo);
    if (!valid || echo != PEER_EPOCH)
      env.fail($sformatf("echo after the first cell: valid %0d echo %0d, expected 1 and %0d", valid, echo,
                         PEER_EPOCH));
    run_steps(env.refresh);
    expect_unheard(OTHER, from, "other peer");

    // a valid echo that differs opens nothing, a matching one opens every active plane
    deliver(peer_cell(0, 1, (epoch + 1) % 8), "valid echo of another epoch", echoed, open);
    expect_update("valid echo of another epoch", echoed, open, 0, 4'b0000);
    deliver(peer_cell(0, 1, epoch), "valid matching echo", echoed, open);
    expect_update("valid matching echo", echoed, open, 1, 4'b1111);

    // a restart announcement is held to the same rule
    deliver(peer_cell(1, 0, epoch), "announcement without valid bit", echoed, open);
    expect_update("announcement without valid bit", echoed, open, 0, 4'b0000);
    deliver(peer_cell(1, 1, epoch), "valid announcement", echoed, open);
    expect_update("valid announcement", echoed, open, 1, 4'b1111);

    // a disable forgets what was heard, so the next life starts unheard again
    bus.csr_enable = 0;
    env.enabled = 0;
    run_steps(200);
    bus.csr_enable = 1;
    env.enabled = 1;
    env.enable_cycle = env.cycle + 1;
    env.quiet_end = -1;
    from = sent_peer.size();
    wait_quiet_end("enable");
    run_steps(env.refresh + 200);
    expect_unheard(PEER, from, "after enable");

    env.finish();
    $finish;
  end

  initial watchdog(40000);

endmodule
