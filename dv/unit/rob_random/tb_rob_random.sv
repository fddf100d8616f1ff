// rsf_rob with many windows, reordering, loss, duplicates and stray cells
module tb_rob_random;
  import rob_tb_pkg::*;

  `include "rob_bench.svh"

  initial begin
    env = new(bus, "rob_random");
    env.gap_timeout = 256;
    env.loss_pct = 2;
    env.dup_pct = 3;
    env.junk_pct = 4;
    env.reset_and_enable();

    for (int k = 0; k < 12; k++) begin
      env.run(1);
      env.open_window(k * 5, k == 3 ? 4080 : int'($urandom_range(4095)));
    end
    env.run(40000);
    env.drain_all();
    if (env.skips == 0) env.fail("no gap skip in a run with loss");
    env.finish();
    $finish;
  end

  initial watchdog(60000);

endmodule
