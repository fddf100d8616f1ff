// rsf_rob loss rule across a restart of a source: stamps of its old life never let a window skip
module tb_rob_restart_stamp;
  import rob_tb_pkg::*;

  `include "rob_bench.svh"

  localparam int Win = 9;
  localparam int Src = Win / RSF_NUM_CLASSES;
  localparam int SlowPlane = 2;

  // The send time of the old life was far ahead of the new one, so its last
  // stamp on a plane reads as later than every cell of the new life
  localparam int OldLifeAhead = 24'h20_0000;

  initial begin
    int skips_before;
    env = new(bus, "rob_restart_stamp");
    env.start_loss_test(Win);
    env.run(1000);

    // old life: its last stamp on the slow plane, then nothing more there
    env.send_new = 0;
    env.ctl_period = 0;
    env.run(600);
    env.settle_plane(SlowPlane);
    env.queue_stamp(Src, SlowPlane, int'(bus.cal_time[23:0]) + OldLifeAhead);
    env.settle_plane(SlowPlane);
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
    env.check_plane_order_losses(1);
    env.drain_and_finish();
    $finish;
  end

  initial watchdog(60000);

endmodule
