// rsf_rob with one window, in-order and reordered arrival
module tb_rob_basic;
  import rob_tb_pkg::*;

  `include "rob_bench.svh"

  initial begin
    env = new(bus, "rob_basic");
    env.reorder = 0;
    env.reset_and_enable();
    env.open_window(5, 100);
    env.run(2000);

    // reordered arrival
    env.reorder = 1;
    env.run(4000);
    env.drain_all();
    if (env.released[5] < 300) env.fail($sformatf("only %0d cells released", env.released[5]));
    if (env.skips != 0) env.fail($sformatf("%0d gap skips with no loss", env.skips));
    env.finish();
    $finish;
  end

  initial watchdog(20000);

endmodule
