// rsf_crd with a request of some kind in every cycle
module tb_crd_every_cycle;
  import crd_tb_pkg::*;

  localparam int CYCLES = 12000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  crd_if bus (.clk(clk));
  crd_harness harness (.bus(bus));

  crd_env env;
  int busy_before;
  int sent_before;
  int freed_before;

  initial begin
    env = new(bus, "crd_every_cycle");
    env.ep_id = 4;
    env.ep_count = 5;
    env.peer_en = 16'h001F;
    env.class_mode = {RSF_MODE_BE, RSF_MODE_BE, RSF_MODE_GC, RSF_MODE_GC};
    env.refresh = 1024;
    env.drain_rate = 2048;
    env.pkt_pct = 60;
    env.max_len = 12;
    env.spray_min = 1;
    env.spray_max = 4;
    env.peer_ctl_min = 24;
    env.peer_ctl_max = 60;
    env.reset_and_enable(10);
    env.run(env.quiet_len + 1500);

    // from here no cycle goes without a request
    env.fill_idle = 1;
    busy_before = env.busy_cycles;
    sent_before = env.pkts_sent;
    freed_before = env.cells_freed;
    env.run(CYCLES);
    if (env.busy_cycles - busy_before != CYCLES)
      env.fail($sformatf("%0d of %0d cycles carried a request", env.busy_cycles - busy_before, CYCLES));
    env.fill_idle = 0;
    env.pkt_pct = 0;
    for (int p = 0; p < RSF_NUM_EP; p++) env.peers[p].pkt_pct = 0;
    env.run(4000);

    if (env.pkts_sent - sent_before < 100)
      env.fail($sformatf("only %0d packets sent", env.pkts_sent - sent_before));
    if (env.cells_freed - freed_before < 1000)
      env.fail($sformatf("only %0d peer cells freed", env.cells_freed - freed_before));
    for (int v = 0; v < RSF_NUM_VOQ; v++)
      if (env.pkts[v].size() != 0) env.fail($sformatf("VOQ %0d kept %0d packets", v, env.pkts[v].size()));
    env.finish();
    $finish;
  end

  initial begin
    #(10 * 30000);
    $fatal(1, "watchdog timeout");
  end

endmodule
