// rsf_rob drops a cell that turns up after its window skipped it on the gap timeout
module tb_rob_behind;
  import rob_tb_pkg::*;

  `include "rob_bench.svh"

  initial begin
    env = new(bus, "rob_behind");
    env.gap_timeout = 200;
    env.send_pct = 30;
    env.reset_and_enable();
    env.open_window(4, 3000);
    env.run(1500);
    repeat (3) begin
      env.plane_stall[1] = 1;
      env.run(1200);
      env.plane_stall[1] = 0;
      env.run(800);
    end
    env.drain_all();
    if (env.exp_drop[DROP_WINDOW] == 0) env.fail("no cell arrived behind its window");
    if (env.timeout_skips == 0) env.fail("no skip on the gap timeout");
    env.finish();
    $finish;
  end

  initial watchdog(30000);

endmodule
