// rsf_crd mask epoch and echo while the active planes shrink and grow under traffic
module tb_crd_mask_epoch;
  import crd_tb_pkg::*;

  localparam int Steps = 24;
  localparam int StepCycles = 900;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  crd_if bus (.clk(clk));
  crd_harness harness (.bus(bus));

  crd_env env;

  // A plane leaves the unit's view at once and the model's a few cycles
  // later, because an offer already on the plane may still be taken
  task automatic set_planes(logic [3:0] planes);
    logic [3:0] previous = env.plane_active;
    bus.spr_plane_active  = planes;
    bus.spr_plane_rx_mask = planes;
    env.plane_active = previous | planes;
    env.run(4);
    env.plane_active = planes;
  endtask

  initial begin
    logic [3:0] planes;
    int unmatched;
    env = new(bus, "crd_mask_epoch");
    env.ep_id = 0;
    env.ep_count = 4;
    env.peer_en = 16'h000F;
    env.class_mode = {RSF_MODE_SCHED, RSF_MODE_BE, RSF_MODE_GC, RSF_MODE_GC};
    env.pkt_pct = 40;
    env.max_len = 16;
    env.reset_and_enable(10);
    env.run(env.quiet_len + 500);
    unmatched = 0;

    // one plane drops and returns, two return in one cycle, two in
    // consecutive cycles, and a return just after a drop
    for (int step = 0; step < Steps; step++) begin
      case (step % 6)
        0: planes = 4'b1011;
        1: planes = 4'b1111;
        2: planes = 4'b0101;
        3: planes = 4'b1111;
        4: planes = 4'b0110;
        default: planes = 4'b1111;
      endcase
      if (step % 6 == 5) begin
        set_planes(4'b0111);
        env.run(1);
      end
      set_planes(planes);
      repeat (StepCycles) begin
        env.run(1);
        if (bus.crd_peer_upd_valid && !bus.crd_peer_upd_echoed) unmatched++;
      end
    end

    if (env.opens_seen < Steps) env.fail($sformatf("only %0d updates with a matching echo", env.opens_seen));
    if (unmatched == 0) env.fail("no update with an old echo after a plane returned");
    $display("crd_mask_epoch: %0d updates with a matching echo, %0d without", env.opens_seen, unmatched);
    env.finish();
    $finish;
  end

  initial begin
    #(10 * (Steps * (StepCycles + 10) + 6000));
    $fatal(1, "watchdog timeout");
  end

endmodule
