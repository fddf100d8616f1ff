// rsf_rob scheduled cells next to credit traffic, presented two cycles before release
module tb_rob_sched;
  import rob_tb_pkg::*;

  `include "rob_bench.svh"

  initial begin
    env = new(bus, "rob_sched");
    env.sched_pct = 40;
    env.delay = 300;
    env.reset_and_enable();
    env.open_window(1, 10);
    env.open_window(22, 500);
    env.run(15000);
    if (env.sched_seen < 200) env.fail($sformatf("only %0d scheduled cells presented", env.sched_seen));

    // a short D, so cells that waited on a plane come too late or too close
    env.delay = 30;
    bus.csr_delay = 13'd30;
    env.send_pct = 40;
    env.run(5000);
    if (env.sched_drops == 0) env.fail("no scheduled cell dropped with a short D");
    env.drain_all();
    env.finish();
    $finish;
  end

  initial watchdog(30000);

endmodule
