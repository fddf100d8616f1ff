// rsf_rob plane-order loss rule: lost cells skipped early, cells on a slow live plane kept
module tb_rob_plane;
  import rob_tb_pkg::*;

  `include "rob_bench.svh"

  localparam int Win = 9;
  localparam int Src = Win / RSF_NUM_CLASSES;

  initial begin
    int skips_before;
    env = new(bus, "rob_plane");
    env.start_loss_test(Win);
    env.open_window(Win + 1, 20);
    env.run(1000);

    // a cell lost on one plane goes once every plane has passed a later cell
    env.lose_cells(2, 20);
    if (env.plane_skips < 15) env.fail($sformatf("only %0d of 20 losses skipped by plane order", env.plane_skips));
    if (env.timeout_skips != 0) env.fail($sformatf("%0d skips waited for the timeout", env.timeout_skips));
    if (env.max_plane_skip_wait > 1000)
      env.fail($sformatf("a plane-order skip took %0d cycles", env.max_plane_skip_wait));

    // cells queued on a slow plane that is up are never skipped
    env.run(1000);
    skips_before = env.skips;
    env.plane_stall[3] = 1;
    env.run(3000);
    env.plane_stall[3] = 0;
    env.run(1000);
    if (env.skips != skips_before) env.fail($sformatf("%0d skips around a slow plane", env.skips - skips_before));

    // a plane that is down at this receiver no longer counts
    env.max_plane_skip_wait = 0;
    env.plane_up[1] = 0;
    foreach (env.plane_q[1][k]) if (env.plane_q[1][k] >= 0) env.cell_lost[env.plane_q[1][k]] = 1;
    env.plane_q[1].delete();
    env.run(1000);
    env.lose_cells(2, 10);
    env.plane_up[1] = 1;
    env.run(500);

    // nor does a plane the source has left out of its transmit mask
    env.announce(Src, 4'b1011);
    env.run(500);
    env.lose_cells(0, 10);
    if (env.timeout_skips != 0) env.fail($sformatf("%0d skips waited for the timeout", env.timeout_skips));
    if (env.max_plane_skip_wait > 1000)
      env.fail($sformatf("a plane-order skip took %0d cycles", env.max_plane_skip_wait));
    env.announce(Src, 4'b1111);
    env.drain_and_finish();
    $finish;
  end

  initial watchdog(60000);

endmodule
