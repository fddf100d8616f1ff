// rsf_rob loss rule across a restart: old-life stamps that come in after the first normal control cell
module tb_rob_restart_plane_gate;
  import rob_tb_pkg::*;

  `include "rob_bench.svh"

  localparam int Win = 9;
  localparam int Src = Win / RSF_NUM_CLASSES;
  localparam int LatePlane = 1;
  localparam int HeldPlane = 2;

  // The old life's send time was well ahead of the new one, so its stamps
  // read as later than every cell of the new life
  localparam int OldLifeAhead = 24'h20_0000;

  initial begin
    int skips_before;
    int stamps_before;
    int waiting;
    env = new(bus, "rob_restart_plane_gate");
    env.start_loss_test(Win);
    env.run(1000);

    // old life: its last control cells queue behind other traffic on two planes
    env.send_new = 0;
    env.ctl_period = 0;
    env.run(600);
    for (int p = 0; p < RSF_NUM_PLANES; p++) env.settle_plane(p);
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
    env.settle_plane(LatePlane);
    env.settle_plane(HeldPlane);
    env.plane_stall[HeldPlane] = 1;
    if (env.stamp_src.size() != stamps_before) env.fail("stamps queued while the old ones came through");

    // new life: its cells on the held plane wait behind it
    skips_before = env.skips;
    env.ctl_period = 100;
    env.ctl_accepted = 1;
    env.send_new = 1;
    env.run(3000);
    waiting = env.cells_waiting(HeldPlane);
    if (waiting == 0) env.fail($sformatf("no cell of the new life waits on plane %0d", HeldPlane));
    env.plane_stall[HeldPlane] = 0;
    env.run(1000);
    if (env.skips != skips_before)
      env.fail($sformatf("%0d skips while %0d cells of the new life sat on plane %0d", env.skips - skips_before,
                         waiting, HeldPlane));
    if (env.released[Win] < 100) env.fail($sformatf("only %0d cells released", env.released[Win]));

    // every plane has had a control cell of the new life, so losses are found by plane order
    env.check_plane_order_losses(HeldPlane);
    env.drain_and_finish();
    $finish;
  end

  initial watchdog(60000);

endmodule
