// rsf_crd under random traffic and control-cell loss, delay and reordering
module tb_crd_random;
  import crd_tb_pkg::*;

  localparam int CYCLES = 40000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  crd_if bus (.clk(clk));
  crd_harness harness (.bus(bus));

  crd_env env;

  initial begin
    env = new(bus, "crd_random");
    env.ep_id = 2;
    env.ep_count = 6;
    env.peer_en = 16'b0000_0000_0010_1111;
    env.class_mode = {RSF_MODE_SCHED, RSF_MODE_BE, RSF_MODE_GC, RSF_MODE_GC};
    env.refresh = 1024;
    env.sched_part = 256;
    env.drain_rate = 2048;
    env.plane_active = 4'b1011;
    env.loss_pct = 3;
    env.pkt_pct = 40;
    env.max_len = 24;
    env.reset_and_enable(20);
    env.run(CYCLES / 2);

    // peer 3 restarts in mid-traffic
    env.peers[3].restart(env.cycle, 250);
    env.run(CYCLES / 2);

    if (env.pkts_sent < 50) env.fail($sformatf("only %0d packets sent by the unit", env.pkts_sent));
    if (env.cells_freed < 500) env.fail($sformatf("only %0d peer cells freed", env.cells_freed));
    if (env.sync_pulses < 12) env.fail($sformatf("only %0d window syncs", env.sync_pulses));
    env.finish();
    $finish;
  end

  initial begin
    #(10 * (CYCLES + 2000));
    $fatal(1, "watchdog timeout");
  end

endmodule
