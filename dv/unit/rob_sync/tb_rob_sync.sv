// rsf_rob sync flush of a window that holds cells
module tb_rob_sync;
  import rob_tb_pkg::*;

  `include "rob_bench.svh"

  initial begin
    env = new(bus, "rob_sync");
    env.gap_timeout = 2000;
    env.loss_pct = 5;
    env.reset_and_enable();
    env.open_window(3, 4000);
    env.run(1);
    env.open_window(9, 10);
    env.run(1500);
    if (env.held[3].size() == 0) env.fail("window 3 holds no cell before its sync");
    env.sync(3, 1000);
    env.run(1);
    env.run(1500);
    env.loss_pct = 0;
    env.sync(9, 3000);
    env.run(1);
    env.run(1500);
    env.drain_all();
    if (env.exp_drop[DROP_RESYNC] == 0) env.fail("no cell flushed by the syncs");
    env.finish();
    $finish;
  end

  initial watchdog(30000);

endmodule
