// rsf_rob loss rule after a long outage: a stamp older than half the stamp range never lets a window skip
module tb_rob_stamp_age;
  import rob_tb_pkg::*;

  `include "rob_bench.svh"

  localparam int Win = 9;
  localparam int Src = Win / RSF_NUM_CLASSES;
  localparam int DownPlane = 3;

  // Longer than 2^23 cycles, so the last stamp from before the outage reads
  // as later than every new cell modulo 2^24
  localparam int OutageCycles = (1 << 23) + (1 << 20);

  task automatic settle();
    int waited = 0;
    while ((env.in_flight() != 0 || env.cur >= 0 || env.rel_q_id.size() != 0 || env.rd_state != 0)
           && waited < 4000) begin
      env.run(1);
      waited++;
    end
    env.run(100);
    if (waited == 4000) env.fail("traffic did not settle before the outage");
  endtask

  // Nothing arrives while the time runs on. The env is left out to keep the
  // millions of cycles cheap, and every valid toward rsf_rob is low.
  task automatic outage(int cycles);
    @(negedge clk);
    bus.spr_rx_valid = 0;
    bus.spr_stamp_valid = 0;
    bus.crd_peer_upd_valid = 0;
    bus.crd_win_upd_valid = 0;
    bus.crd_sync_valid = 0;
    bus.rsm_rd_valid = 0;
    bus.rsm_free_valid = 0;
    bus.sm_tv_req = 0;
    repeat (cycles) begin
      @(negedge clk);
      bus.cal_time = bus.cal_time + 1;
      if (bus.rob_chk !== '0) env.fail($sformatf("rob_chk = %b during the outage", bus.rob_chk));
    end
  endtask

  initial begin
    int skips_before;
    int waiting;
    env = new(bus, "rob_stamp_age");
    env.start_loss_test(Win);
    env.run(2000);

    // The source's link to the plane goes down at its end. Its control cell
    // says so and it sends on the other three planes, while the plane stays
    // up here and keeps the source's last stamp on it.
    env.send_new = 0;
    settle();
    env.queue_control(Src, 0, 0, 4'b0111, 4'b0111);
    env.run(200);
    settle();
    outage(OutageCycles);

    // The link returns and the source's first cells on the plane wait there
    // while later cells and control cells pass them on the other planes
    env.run(1);
    skips_before = env.skips;
    env.plane_stall[DownPlane] = 1;
    env.queue_control(Src, 0, 0, 4'hF, 4'hF);
    env.run(100);
    env.send_new = 1;
    env.run(3000);
    waiting = env.cells_waiting(DownPlane);
    if (waiting == 0) env.fail($sformatf("no cell waits on plane %0d", DownPlane));
    env.plane_stall[DownPlane] = 0;
    env.run(1000);
    if (env.skips != skips_before)
      env.fail($sformatf("%0d skips while %0d cells sat on plane %0d", env.skips - skips_before, waiting, DownPlane));
    if (env.released[Win] < 100) env.fail($sformatf("only %0d cells released", env.released[Win]));

    // fresh stamps on every plane, so losses are found by plane order again
    env.check_plane_order_losses(DownPlane);
    env.drain_and_finish();
    $finish;
  end

  initial watchdog(OutageCycles + 100000);

endmodule
