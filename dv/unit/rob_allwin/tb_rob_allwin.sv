// rsf_rob with all 64 windows open in turn and a request in every cycle
module tb_rob_allwin;
  import rob_tb_pkg::*;

  `include "rob_bench.svh"
  int busy;
  int cycles;

  always @(posedge clk) begin
    if (env != null && env.cycle > 2000 && env.send_new) begin
      cycles++;
      if (harness.dut.u_pipe.issue_any) busy++;
    end
  end

  initial begin
    env = new(bus, "rob_allwin");
    env.gap_timeout = 400;
    env.loss_pct = 1;
    env.send_pct = 3;
    env.rx_pct = 100;
    env.plane_gap = 4;
    env.ctl_period = 1000;
    env.rel_ready_pct = 90;
    env.reset_and_enable();
    for (int w = 0; w < RSF_NUM_WIN; w++) env.open_window(w, (w * 67) % 4096);
    env.run(30000);
    env.drain_all();
    for (int w = 0; w < RSF_NUM_WIN; w++)
      if (env.released[w] < 20) env.fail($sformatf("window %0d released only %0d cells", w, env.released[w]));
    if (busy * 100 < cycles * 99)
      env.fail($sformatf("window pipeline took a request in only %0d of %0d cycles", busy, cycles));
    $display("rob_allwin: pipeline busy in %0d of %0d cycles", busy, cycles);
    env.finish();
    $finish;
  end

  initial watchdog(60000);

endmodule
