// rsf_crd packet starts racing grant updates on one VOQ, design review row B4
module tb_crd_go_b4;
  import crd_tb_pkg::*;

  localparam int ROUNDS = 60;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  crd_if bus (.clk(clk));
  crd_harness harness (.bus(bus));

  crd_env env;
  int limit;
  int start_next;
  int sent_before;
  int refused_before;
  int queued_cells;

  // A grant from peer 0 for class 0 that echoes the flow's epoch
  task automatic grant(int new_limit);
    crd_msg m = new();
    m.gnt_valid[0] = 1;
    m.gnt_epoch[0] = env.src_epoch[0];
    m.gnt_limit[0] = new_limit;
    env.inject(0, env.peers[0].tx_seq, m.pack());
    env.peers[0].tx_seq = seq_add(env.peers[0].tx_seq, 1);
    limit = new_limit;
  endtask

  initial begin
    env = new(bus, "crd_go_b4");
    env.ep_id = 1;
    env.ep_count = 2;
    env.peer_en = 16'h0003;
    env.class_mode = {RSF_MODE_SCHED, RSF_MODE_SCHED, RSF_MODE_SCHED, RSF_MODE_GC};
    env.lat_min = 20;
    env.lat_max = 40;
    env.reset_and_enable(10);
    env.run(env.quiet_len + 1500);
    if (!env.src_synced[0]) env.fail("VOQ 0 never synced");

    // From here the test speaks for peer 0, and spr starts packets as fast as
    // the go handshake allows, whatever the eligible hint says.
    env.peers[0].auto_ctl = 0;
    env.run(300);
    env.go_any = 1;
    env.spray_min = 1;
    env.spray_max = 1;
    start_next = env.ns[0];
    limit = env.src_limit[0];
    if (seq_dist(start_next, limit) != 0)
      env.fail($sformatf("VOQ 0 holds %0d cells of credit before the test", seq_dist(start_next, limit)));

    // 6 cells of credit and two 4-cell packets: the second must wait
    sent_before = env.pkts_sent;
    refused_before = env.go_refused;
    grant(seq_add(start_next, 6));
    env.run(60);
    env.add_packet(0, 4);
    env.add_packet(0, 4);
    env.run(300);
    if (env.pkts_sent - sent_before != 1)
      env.fail($sformatf("%0d packets started with credit for one", env.pkts_sent - sent_before));
    if (env.go_refused == refused_before) env.fail("the second packet was never refused");
    if (env.ns[0] != seq_add(start_next, 4)) env.fail($sformatf("next_seq %0d after one packet", env.ns[0]));
    grant(seq_add(start_next, 8));
    env.run(100);
    if (env.pkts_sent - sent_before != 2) env.fail("the second packet did not start on its grant");

    // grants of 0 to 9 cells racing packets of 1 to 8 cells
    queued_cells = 0;
    for (int r = 0; r < ROUNDS; r++) begin
      automatic int len = rand_range(1, 8);
      env.add_packet(0, len);
      queued_cells += len;
      env.run(rand_range(0, 6));
      grant(seq_add(limit, rand_range(0, 9)));
      env.run(rand_range(1, 12));
    end
    env.run(400);
    if (seq_dist(env.ns[0], limit) >= RSF_MAX_PKT_CELLS + 1 && env.pkts[0].size() != 0)
      env.fail($sformatf("VOQ 0 stalled with %0d cells of credit", seq_dist(env.ns[0], limit)));

    // enough credit for the rest
    grant(seq_add(limit, queued_cells));
    env.run(1500);
    if (env.pkts[0].size() != 0) env.fail($sformatf("%0d packets left in VOQ 0", env.pkts[0].size()));
    if (env.pkts_sent - sent_before != ROUNDS + 2)
      env.fail($sformatf("%0d packets sent, expected %0d", env.pkts_sent - sent_before, ROUNDS + 2));
    if (env.go_refused == refused_before) env.fail("no go was refused");
    $display("crd_go_b4: %0d refused goes during the race", env.go_refused - refused_before);
    env.finish();
    $finish;
  end

  initial begin
    #(10 * 20000);
    $fatal(1, "watchdog timeout");
  end

endmodule
