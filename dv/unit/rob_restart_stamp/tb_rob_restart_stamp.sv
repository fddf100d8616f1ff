// rsf_rob loss rule across a restart of a source: stamps of its old life never let a window skip
module tb_rob_restart_stamp;
  import rob_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  rob_if bus (.clk(clk));
  rob_harness harness (.bus(bus));

  rob_env env;

  localparam int Win = 9;
  localparam int Src = Win / RSF_NUM_CLASSES;
  localparam int SlowPlane = 2;

  // The send time of the old life was far ahead of the new one, so its last
  // stamp on a plane reads as later than every cell of the new life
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
    env = new(bus, "rob_restart_stamp");
    env.gap_timeout = 20000;
    env.send_pct = 40;
    env.ctl_period = 100;
    env.reset_and_enable();
    env.open_window(Win, 700);
    env.run(1000);

    // old life: its last stamp on the slow plane, then nothing more there
    env.send_new = 0;
    env.ctl_period = 0;
    env.run(600);
    settle_plane(SlowPlane);
    env.queue_stamp(Src, SlowPlane, int'(bus.cal_time[23:0]) + OldLifeAhead);
    settle_plane(SlowPlane);
    env.plane_stall[SlowPlane] = 1;

    // restart announced, the window synced again, then the first normal control cell
    env.ctl_period = 100;
    env.queue_control(Src, 0, 1);
    env.run(200);
    env.open_window(Win, 40);
    env.run(200);
    env.ctl_accepted = 1;
    env.queue_control(Src, 0, 0);
    env.run(100);

    // new life: the cells queued on the slow plane wait for it
    skips_before = env.skips;
    env.send_new = 1;
    env.run(3000);
    env.plane_stall[SlowPlane] = 0;
    env.run(1000);
    if (env.skips != skips_before)
      env.fail($sformatf("%0d skips while cells of the new life sat on plane %0d", env.skips - skips_before,
                         SlowPlane));
    if (env.released[Win] < 100) env.fail($sformatf("only %0d cells released", env.released[Win]));

    // losses of the new life are still found by plane order
    env.run(500);
    repeat (10) begin
      env.drop_next[1] = 1;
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
