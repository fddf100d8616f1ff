// rsf_rob with every kind of request returning to one window within the pipeline depth
module tb_rob_b2b;
  import rob_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  rob_if bus (.clk(clk));
  rob_harness harness (.bus(bus));

  rob_env env;

  `include "unit_end.svh"

  // Requests that find the same window one, two or three stages ahead, per kind
  int ahead[3][8];
  int copy_ahead;

  logic [6:0] hist1;
  logic [6:0] hist2;
  logic [6:0] upd1;

  always @(posedge clk) begin
    if (harness.dut.u_pipe.s2_valid) begin
      automatic int k = int'(harness.dut.u_pipe.s2_kind);
      automatic logic [6:0] here = {1'b1, harness.dut.u_pipe.s2_win};
      if ({harness.dut.u_pipe.s3_valid, harness.dut.u_pipe.s3_win} == here) ahead[0][k]++;
      if (hist1 == here) ahead[1][k]++;
      if (hist2 == here) ahead[2][k]++;
      if (upd1 == here) copy_ahead++;
    end
    hist2 <= hist1;
    hist1 <= {harness.dut.u_pipe.s3_valid, harness.dut.u_pipe.s3_win};
    upd1  <= {bus.crd_win_upd_valid, bus.crd_win_upd_win};
  end

  initial begin
    automatic string kinds[6] = '{"none", "free", "sync", "arrival", "release", "scan"};
    env = new(bus, "rob_b2b");
    env.gap_timeout = 300;
    env.loss_pct = 3;
    env.dup_pct = 3;
    env.rx_pct = 100;
    env.rel_ready_pct = 100;
    env.send_pct = 100;
    env.plane_gap = 4;
    env.ctl_period = 100;
    env.reset_and_enable();
    env.open_window(7, 50);
    env.run(3000);
    for (int k = 0; k < 3; k++) begin
      env.sync(7, (k + 1) * 1000);
      env.run(1500);
    end
    env.drain_all();
    for (int k = 1; k < 6; k++)
      if (ahead[0][k] == 0) env.fail($sformatf("no %s request right behind another of its window", kinds[k]));
    for (int d = 1; d < 3; d++)
      if (ahead[d][3] + ahead[d][4] + ahead[d][1] == 0)
        env.fail($sformatf("no request %0d stages behind another of its window", d + 1));
    if (copy_ahead == 0) env.fail("no request right behind a window update of its window");
    $display("rob_b2b: one stage behind free %0d sync %0d arrival %0d release %0d scan %0d, update %0d",
             ahead[0][1], ahead[0][2], ahead[0][3], ahead[0][4], ahead[0][5], copy_ahead);
    env.finish();
    $finish;
  end

  initial watchdog(40000);

endmodule
