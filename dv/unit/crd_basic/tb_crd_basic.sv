// rsf_crd with one peer and one credit flow each way
module tb_crd_basic;
  import crd_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  crd_if bus (.clk(clk));
  crd_harness harness (.bus(bus));

  crd_env env;
  int first_elig;

  initial begin
    env = new(bus, "crd_basic");
    env.ep_id = 1;
    env.ep_count = 2;
    env.peer_en = 16'h0003;
    env.class_mode = {RSF_MODE_SCHED, RSF_MODE_SCHED, RSF_MODE_SCHED, RSF_MODE_GC};
    env.lat_min = 40;
    env.lat_max = 60;
    env.reset_and_enable(10);

    // quiet period and announcements
    env.run(env.quiet_len + 100);
    if (env.quiet_end < 0) env.fail("quiet period never ended");

    // sync of both directions, then one packet each way
    env.add_packet(0, 10);
    env.peers[0].s_pkts[0].push_back(12);
    first_elig = -1;
    repeat (1500) begin
      env.run(1);
      if (first_elig < 0 && bus.crd_voq_elig[0]) first_elig = env.cycle;
    end
    if (!env.src_synced[0]) env.fail("VOQ 0 never synced");
    if (first_elig < 0) env.fail("VOQ 0 never eligible");
    if (env.pkts_sent != 1) env.fail($sformatf("%0d packets sent, expected 1", env.pkts_sent));
    if (env.sync_pulses != 1) env.fail($sformatf("%0d window syncs, expected 1", env.sync_pulses));
    if (env.peers[0].cells_received != 10)
      env.fail($sformatf("peer received %0d cells, expected 10", env.peers[0].cells_received));
    if (env.cells_freed != 12) env.fail($sformatf("%0d cells freed at the unit, expected 12", env.cells_freed));

    // a steady stream of packets and the refresh cadence with no traffic change
    for (int k = 0; k < 20; k++) begin
      env.add_packet(0, 1 + k % 32);
      env.peers[0].s_pkts[0].push_back(32 - k % 32);
    end
    env.run(3 * env.refresh + 3000);
    if (env.pkts_sent != 21) env.fail($sformatf("%0d packets sent, expected 21", env.pkts_sent));
    if (env.resyncs_seen != 0) env.fail($sformatf("%0d resyncs without a cause", env.resyncs_seen));
    env.finish();
    $finish;
  end

  initial begin
    #(10 * 20000);
    $fatal(1, "watchdog timeout");
  end

endmodule
