// rsf_crd restarting while one peer has PEER_EN clear and another is at EP_COUNT
module tb_crd_late_announce;
  import crd_tb_pkg::*;

  localparam int COUNT = 4;
  localparam int OFF_PEER = 2;
  localparam int FAR_PEER = COUNT;
  localparam bit [15:0] PEERS_ON = 16'h001F;

  `include "crd_bench.svh"
  `include "unit_end.svh"

  crd_env env;

  // control cells to each peer in one life
  int anns_quiet[RSF_NUM_EP];
  int anns_late[RSF_NUM_EP];
  int normals[RSF_NUM_EP];
  int late_cycle[RSF_NUM_EP];

  function automatic bit missed(int p);
    return p == OFF_PEER || p == FAR_PEER;
  endfunction

  function automatic void take();
    crd_msg m = new();
    int p = int'(bus.crd_ctl_peer);
    m.unpack(bus.crd_ctl_payload);
    // an offer of the quiet period may be taken just after it
    if (bus.crd_quiet || (env.quiet_end >= 0 && env.cycle - env.quiet_end < 8 && m.restart && !missed(p))) begin
      if (m.restart) anns_quiet[p]++;
      if (missed(p)) env.fail($sformatf("control cell to peer %0d in the quiet period", p));
      return;
    end
    if (m.restart) begin
      if (!missed(p)) env.fail($sformatf("announcement to peer %0d after its quiet period", p));
      else if (normals[p] != 0)
        env.fail($sformatf("announcement to peer %0d after %0d normal cells", p, normals[p]));
      else if (anns_late[p] >= 2) env.fail($sformatf("third late announcement to peer %0d", p));
      if (m.has_content()) env.fail($sformatf("late announcement to peer %0d carries a valid lane", p));
      if (anns_late[p] == 1 && env.cycle - late_cycle[p] < CTL_SPACING)
        env.fail($sformatf("late announcements to peer %0d only %0d cycles apart", p,
                           env.cycle - late_cycle[p]));
      anns_late[p]++;
      late_cycle[p] = env.cycle;
    end else begin
      if (missed(p) && anns_late[p] < 2)
        env.fail($sformatf("normal cell to peer %0d after %0d late announcements", p, anns_late[p]));
      normals[p]++;
    end
  endfunction

  task automatic step();
    env.run(1);
    if (bus.spr_ctl_ready && bus.crd_ctl_valid && env.enabled) take();
  endtask

  task automatic run_steps(int cycles);
    repeat (cycles) step();
  endtask

  task automatic clear_counts();
    for (int p = 0; p < RSF_NUM_EP; p++) begin
      anns_quiet[p] = 0;
      anns_late[p] = 0;
      normals[p] = 0;
      late_cycle[p] = -1000;
    end
  endtask

  task automatic set_peers(bit [15:0] enables, int count);
    env.peer_en = enables;
    env.ep_count = count;
    bus.csr_peer_en = enables;
    bus.csr_ep_count = RSF_EPCNT_W'(count);
  endtask

  // The two peers come back together. Silence and cadence count from here.
  task automatic bring_back();
    set_peers(PEERS_ON, COUNT + 1);
    for (int p = 0; p < RSF_NUM_EP; p++)
      if (missed(p)) begin
        env.last_accept[p] = env.cycle;
        env.last_unreached[p] = env.cycle;
      end
  endtask

  task automatic wait_quiet_end(string life);
    int waited = 0;
    while (env.quiet_end < 0 && waited < 3 * env.quiet_len) begin
      step();
      waited++;
    end
    if (env.quiet_end < 0) $fatal(1, "%s: quiet period never ended", life);
  endtask

  task automatic check_life(string life);
    for (int p = 0; p < COUNT + 1; p++) begin
      if (p == env.ep_id) continue;
      if (missed(p)) begin
        if (anns_late[p] != 2)
          env.fail($sformatf("%s: peer %0d got %0d announcements after it was enabled, expected 2", life, p,
                             anns_late[p]));
        if (normals[p] == 0) env.fail($sformatf("%s: no normal cell to peer %0d after its announcements", life, p));
      end else if (anns_quiet[p] == 0) begin
        env.fail($sformatf("%s: no announcement to peer %0d in the quiet period", life, p));
      end
    end
    $display("[%0d] %s: peer %0d got %0d late announcements, peer %0d got %0d", env.cycle, life, OFF_PEER,
             anns_late[OFF_PEER], FAR_PEER, anns_late[FAR_PEER]);
  endtask

  // The missed peers stay out for a while after the quiet period, so the
  // announcements they get cannot belong to it.
  task automatic one_life(string life, int out_after);
    wait_quiet_end(life);
    run_steps(out_after);
    for (int p = 0; p < COUNT + 1; p++)
      if (missed(p) && anns_quiet[p] + anns_late[p] + normals[p] != 0)
        env.fail($sformatf("%s: %0d cells to peer %0d while it was not enabled", life,
                           anns_quiet[p] + anns_late[p] + normals[p], p));
    bring_back();
    run_steps(3 * env.refresh);
    check_life(life);
  endtask

  initial begin
    env = new(bus, "crd_late_announce");
    env.ep_id = 0;
    env.refresh = 512;
    env.quiet_drop = 1;
    clear_counts();

    // restart by reset
    set_peers(PEERS_ON & ~(16'h1 << OFF_PEER), COUNT);
    env.reset_and_enable(10);
    one_life("reset", 700);

    // restart by enable, with the two peers out again
    env.disable_unit();
    set_peers(PEERS_ON & ~(16'h1 << OFF_PEER), COUNT);
    run_steps(200);
    clear_counts();
    env.enable_unit();
    one_life("enable", 1500);

    // a peer that heard the quiet period gets nothing more
    run_steps(2 * env.refresh);
    for (int p = 0; p < COUNT + 1; p++)
      if (missed(p) && anns_late[p] != 2)
        env.fail($sformatf("peer %0d got %0d late announcements in all", p, anns_late[p]));

    env.finish();
    $finish;
  end

  initial watchdog(60000);

endmodule
