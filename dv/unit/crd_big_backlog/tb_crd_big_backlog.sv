// A flow reporting a backlog of 3,000 cells beside one reporting 1,900
module tb_crd_big_backlog;
  import crd_tb_pkg::*;

  localparam int WARMUP = 4000;
  localparam int CYCLES = 6000;
  localparam int BIG = 3000;
  localparam int SMALL = 1900;

  // Each peer sends one cell every 4 to 12 cycles while it has credit, so a
  // flow that never runs short moves at least CYCLES / 12 = 500 cells. Its
  // grant round trip here (control spacing, 60-cycle latency each way and
  // the frees) stays well under the 256 cycles that the peer needs to send
  // 64 cells, so the window never runs dry. Completion grants alone give one
  // 4-cell unit per request, which the peer repeats every 64 to 300 cycles,
  // so at most about 6,000 / 124 * 4 = 194 cells. We ask for 400.
  localparam int MIN_CELLS = 400;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  crd_if bus (.clk(clk));
  crd_harness harness (.bus(bus));

  crd_env env;
  int start_big;
  int start_small;
  int sent_big;
  int sent_small;

  // single-cell packets of class 0, BIG queued at peer 0 and SMALL at peer 2
  function automatic void top_up();
    while (env.peers[0].s_pkts[0].size() + env.peers[0].s_remain[0] < BIG)
      env.peers[0].s_pkts[0].push_back(1);
    while (env.peers[2].s_pkts[0].size() + env.peers[2].s_remain[0] < SMALL)
      env.peers[2].s_pkts[0].push_back(1);
  endfunction

  initial begin
    env = new(bus, "crd_big_backlog");
    env.ep_id = 1;
    env.ep_count = 3;
    env.peer_en = 16'h0007;
    env.class_mode = {RSF_MODE_SCHED, RSF_MODE_SCHED, RSF_MODE_SCHED, RSF_MODE_GC};
    env.drain_rate = 1024;
    env.lat_min = 40;
    env.lat_max = 60;
    env.reset_and_enable(10);

    repeat (WARMUP) begin
      top_up();
      env.run(1);
    end
    if (!env.win_applied[0] || !env.win_applied[2 * RSF_NUM_CLASSES])
      env.fail("windows of peers 0 and 2 not synced after the warm-up");

    start_big = env.peers[0].cells_sent;
    start_small = env.peers[2].cells_sent;
    repeat (CYCLES) begin
      top_up();
      env.run(1);
    end
    sent_big = env.peers[0].cells_sent - start_big;
    sent_small = env.peers[2].cells_sent - start_small;

    $display("crd_big_backlog: %0d cells sent with backlog %0d, %0d with backlog %0d, in %0d cycles",
             sent_big, BIG, sent_small, SMALL, CYCLES);
    if (sent_small < MIN_CELLS)
      env.fail($sformatf("flow with backlog %0d sent %0d cells, expected %0d or more", SMALL,
                         sent_small, MIN_CELLS));
    if (sent_big < MIN_CELLS)
      env.fail($sformatf("flow with backlog %0d sent %0d cells, expected %0d or more", BIG, sent_big,
                         MIN_CELLS));
    if (sent_big * 5 < sent_small * 4)
      env.fail($sformatf("flow with backlog %0d sent %0d cells, under 80%% of the %0d of backlog %0d",
                         BIG, sent_big, sent_small, SMALL));
    env.finish();
    $finish;
  end

  initial begin
    #(10 * (WARMUP + CYCLES + 2000));
    $fatal(1, "watchdog timeout");
  end

endmodule
