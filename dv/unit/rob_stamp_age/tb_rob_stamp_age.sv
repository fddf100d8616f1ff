// rsf_rob loss rule after a long outage: a stamp older than half the stamp range never lets a window skip
module tb_rob_stamp_age;
  import rob_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  rob_if bus (.clk(clk));
  rob_harness harness (.bus(bus));

  rob_env env;

  localparam int Win = 9;
  localparam int Src = Win / RSF_NUM_CLASSES;
  localparam int DownPlane = 3;

  // Longer than 2^23 cycles, so the last stamp from before the outage reads
  // as later than every new cell modulo 2^24
  localparam int OutageCycles = (1 << 23) + (1 << 20);

  task automatic settle();
    int waited = 0;
    while ((env.in_flight() != 0 || env.cur >= 0 || env.rel_q_id.size() != 0 || env.rd_state != 0)
           && waited < 4000) begin
      env.run(1);
      waited++;
    end
    env.run(100);
    if (waited == 4000) env.fail("traffic did not settle before the outage");
  endtask

  // Nothing arrives while the time runs on. The env is left out to keep the
  // millions of cycles cheap, and every valid toward rsf_rob is low.
  task automatic outage(int cycles);
    @(negedge clk);
    bus.spr_rx_valid = 0;
    bus.spr_stamp_valid = 0;
    bus.crd_peer_upd_valid = 0;
    bus.crd_win_upd_valid = 0;
    bus.crd_sync_valid = 0;
    bus.rsm_rd_valid = 0;
    bus.rsm_free_valid = 0;
    bus.sm_tv_req = 0;
    repeat (cycles) begin
      @(negedge clk);
      bus.cal_time = bus.cal_time + 1;
      if (bus.rob_chk !== '0) env.fail($sformatf("rob_chk = %b during the outage", bus.rob_chk));
    end
  endtask

  initial begin
    int skips_before;
    int waiting;
    env = new(bus, "rob_stamp_age");
    env.gap_timeout = 20000;
    env.send_pct = 40;
    env.ctl_period = 100;
    env.reset_and_enable();
    env.open_window(Win, 700);
    env.run(2000);

    // The source's link to the plane goes down at its end. Its control cell
    // says so and it sends on the other three planes, while the plane stays
    // up here and keeps the source's last stamp on it.
    env.send_new = 0;
    settle();
    env.queue_control(Src, 0, 0, 4'b0111, 4'b0111);
    env.run(200);
    settle();
    outage(OutageCycles);

    // The link returns and the source's first cells on the plane wait there
    // while later cells and control cells pass them on the other planes
    env.run(1);
    skips_before = env.skips;
    env.plane_stall[DownPlane] = 1;
    env.queue_control(Src, 0, 0, 4'hF, 4'hF);
    env.run(100);
    env.send_new = 1;
    env.run(3000);
    waiting = 0;
    foreach (env.plane_q[DownPlane][k]) if (env.plane_q[DownPlane][k] >= 0) waiting++;
    if (waiting == 0) env.fail($sformatf("no cell waits on plane %0d", DownPlane));
    env.plane_stall[DownPlane] = 0;
    env.run(1000);
    if (env.skips != skips_before)
      env.fail($sformatf("%0d skips while %0d cells sat on plane %0d", env.skips - skips_before, waiting, DownPlane));
    if (env.released[Win] < 100) env.fail($sformatf("only %0d cells released", env.released[Win]));

    // fresh stamps on every plane, so losses are found by plane order again
    env.run(500);
    repeat (10) begin
      env.drop_next[DownPlane] = 1;
      env.run(150);
    end
    if (env.timeout_skips != 0) env.fail($sformatf("%0d skips waited for the timeout", env.timeout_skips));
    if (env.plane_skips < 5) env.fail($sformatf("only %0d of 10 losses skipped by plane order", env.plane_skips));
    env.gap_timeout = 2000;
    bus.csr_gap_timeout = 16'd2000;
    env.drain_all();
    env.finish();
    $finish;
  end

  initial begin
    #(10 * (OutageCycles + 100000));
    $fatal(1, "watchdog timeout");
  end

endmodule
