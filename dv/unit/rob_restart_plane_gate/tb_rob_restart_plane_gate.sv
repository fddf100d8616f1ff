// rsf_rob loss rule across a restart: old-life stamps that come in after the first normal control cell
module tb_rob_restart_plane_gate;
  import rob_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  rob_if bus (.clk(clk));
  rob_harness harness (.bus(bus));

  rob_env env;

  localparam int Win = 9;
  localparam int Src = Win / RSF_NUM_CLASSES;
  localparam int LatePlane = 1;
  localparam int HeldPlane = 2;

  // The old life's send time was well ahead of the new one, so its stamps
  // read as later than every cell of the new life
  localparam int OldLifeAhead = 24'h20_0000;

  task automatic settle_plane(int plane);
    int waited = 0;
    while (env.plane_q[plane].size() != 0 && waited < 2000) begin
      env.run(1);
      waited++;
    end
    if (env.plane_q[plane].size() != 0) env.fail($sformatf("plane %0d did not drain", plane));
  endtask

  initial begin
    int skips_before;
    int stamps_before;
    int waiting;
    env = new(bus, "rob_restart_plane_gate");
    env.gap_timeout = 20000;
    env.send_pct = 40;
    env.ctl_period = 100;
    env.reset_and_enable();
    env.open_window(Win, 700);
    env.run(1000);

    // old life: its last control cells queue behind other traffic on two planes
    env.send_new = 0;
    env.ctl_period = 0;
    env.run(600);
    for (int p = 0; p < RSF_NUM_PLANES; p++) settle_plane(p);
    env.plane_stall[LatePlane] = 1;
    env.plane_stall[HeldPlane] = 1;
    env.queue_stamp(Src, LatePlane, int'(bus.cal_time[23:0]) + OldLifeAhead);
    env.queue_stamp(Src, HeldPlane, int'(bus.cal_time[23:0]) + OldLifeAhead);

    // restart, the window synced again, and the new life's first normal
    // control cells on the two free planes
    env.queue_control(Src, 0, 1);
    env.run(200);
    env.open_window(Win, 40);
    env.run(200);
    env.queue_control(Src, 0, 0);
    env.queue_control(Src, 3, 0);
    env.run(100);

    // only now do the old stamps come through
    stamps_before = env.stamp_src.size();
    env.plane_stall[LatePlane] = 0;
    env.plane_stall[HeldPlane] = 0;
    settle_plane(LatePlane);
    settle_plane(HeldPlane);
    env.plane_stall[HeldPlane] = 1;
    if (env.stamp_src.size() != stamps_before) env.fail("stamps queued while the old ones came through");

    // new life: its cells on the held plane wait behind it
    skips_before = env.skips;
    env.ctl_period = 100;
    env.ctl_accepted = 1;
    env.send_new = 1;
    env.run(3000);
    waiting = 0;
    foreach (env.plane_q[HeldPlane][k]) if (env.plane_q[HeldPlane][k] >= 0) waiting++;
    if (waiting == 0) env.fail($sformatf("no cell of the new life waits on plane %0d", HeldPlane));
    env.plane_stall[HeldPlane] = 0;
    env.run(1000);
    if (env.skips != skips_before)
      env.fail($sformatf("%0d skips while %0d cells of the new life sat on plane %0d", env.skips - skips_before,
                         waiting, HeldPlane));
    if (env.released[Win] < 100) env.fail($sformatf("only %0d cells released", env.released[Win]));

    // every plane has had a control cell of the new life, so losses are found by plane order
    env.run(500);
    repeat (10) begin
      env.drop_next[HeldPlane] = 1;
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
    #(10 * 60000);
    $fatal(1, "watchdog timeout");
  end

endmodule
