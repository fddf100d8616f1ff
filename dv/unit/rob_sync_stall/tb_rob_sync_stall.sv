// rsf_rob answers syncs while rsf_rsm takes no descriptor for a long time
module tb_rob_sync_stall;
  import rob_tb_pkg::*;

  `include "rob_bench.svh"

  localparam int Synced[5] = '{3, 9, 20, 33, 47};

  initial begin
    int acks_before;
    int held_at_sync;

    env = new(bus, "rob_sync_stall");
    env.gap_timeout = 2000;
    env.reset_and_enable();
    env.open_window(3, 4000);
    env.run(1);
    env.open_window(9, 10);
    env.run(1);
    env.open_window(20, 700);
    env.run(1);
    env.open_window(33, 2500);
    env.run(1);
    env.open_window(47, 4090);
    env.run(1500);

    // The host stops and the descriptor queue fills behind it. The sources
    // stop too, because a cell of a full window waits about 66 cycles for
    // the flush walk, which is longer than the environment allows.
    env.rel_ready_pct = 0;
    env.send_new = 0;
    env.run(800);
    if (bus.rob_rel_valid !== 1'b1) env.fail("no descriptor waiting while the host is stopped");
    held_at_sync = 0;
    foreach (Synced[k]) held_at_sync += env.held[Synced[k]].size();

    // Five syncs, each answered while the host still takes nothing
    acks_before = env.acks;
    env.sync(3, 1000);
    env.sync(9, 3000);
    env.sync(20, 100);
    env.sync(33, 60);
    env.sync(47, 2000);
    env.run(2000);
    if (env.acks - acks_before != 5)
      env.fail($sformatf("%0d of 5 syncs answered while the host is stopped", env.acks - acks_before));
    $display("rob_sync_stall: %0d cells held at the syncs, %0d answered with the host stopped",
             held_at_sync, env.acks - acks_before);

    // The host drains, the flush descriptors follow
    env.rel_ready_pct = 70;
    env.send_new = 1;
    env.run(1000);
    env.drain_all();
    env.finish();
    $finish;
  end

  initial watchdog(40000);

endmodule
