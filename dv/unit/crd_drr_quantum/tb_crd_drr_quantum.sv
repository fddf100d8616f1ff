// Two backlogged GC windows with quanta of 16 and 4 cells, paced by the token bucket
module tb_crd_drr_quantum;
  import crd_tb_pkg::*;

  localparam int WARMUP = 4000;
  localparam int CYCLES = 60000;
  localparam int QUEUED = 200;
  localparam int BIG = 16;
  localparam int SMALL = 4;

  // Deficit round robin keeps the cells of each window within one quantum
  // and one completion overdraw (4 cells) of its share over any span in
  // which both are backlogged, so the error is at most BIG + SMALL + 8 = 28
  // cells. At 32 tokens per 1,024 cycles the span carries at least 1,875
  // cells, which makes 1.5%. We allow as much again for visits that were in
  // the pipeline when the turn changed hands, each of which can take a unit.
  localparam real SHARE = real'(BIG) / real'(BIG + SMALL);
  localparam real TOLERANCE = 0.03;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  crd_if bus (.clk(clk));
  crd_harness harness (.bus(bus));

  crd_env env;
  bit counting;
  int limit_seen[2];
  bit synced_seen[2];
  int granted[2];
  real share;

  // keep each class of peer 0 at QUEUED cells or more, in packets of 1 to 4 cells
  function automatic void top_up();
    for (int c = 0; c < 2; c++) begin
      int queued = env.peers[0].s_remain[c];
      foreach (env.peers[0].s_pkts[c][k]) queued += env.peers[0].s_pkts[c][k];
      while (queued < QUEUED) begin
        int len = rand_range(1, 4);
        env.peers[0].s_pkts[c].push_back(len);
        queued += len;
      end
    end
  endfunction

  // limit advances of windows 0 and 1 as rob sees them, a sync excluded
  function automatic void count_grants();
    int w;
    int lim;
    if (!bus.crd_win_upd_valid) return;
    w = int'(bus.crd_win_upd_win);
    if (w > 1) return;
    lim = int'(bus.crd_win_upd_limit);
    if (counting && synced_seen[w] && bus.crd_win_upd_synced &&
        !(bus.crd_sync_valid && int'(bus.crd_sync_win) == w))
      granted[w] += seq_dist(limit_seen[w], lim);
    limit_seen[w] = lim;
    synced_seen[w] = bus.crd_win_upd_synced;
  endfunction

  initial begin
    env = new(bus, "crd_drr_quantum");
    env.ep_id = 1;
    env.ep_count = 2;
    env.peer_en = 16'h0003;
    env.class_mode = {RSF_MODE_SCHED, RSF_MODE_SCHED, RSF_MODE_GC, RSF_MODE_GC};
    env.quantum = {8'd8, 8'd8, 8'(SMALL), 8'(BIG)};
    env.drain_rate = rand_range(32, 64);
    env.lat_min = 40;
    env.lat_max = 60;
    counting = 0;
    granted = '{0, 0};
    synced_seen = '{0, 0};
    limit_seen = '{0, 0};
    env.reset_and_enable(10);

    repeat (WARMUP) begin
      top_up();
      env.run(1);
      count_grants();
    end
    if (!synced_seen[0] || !synced_seen[1]) env.fail("windows 0 and 1 not synced after the warm-up");

    counting = 1;
    repeat (CYCLES) begin
      top_up();
      env.run(1);
      count_grants();
    end

    share = real'(granted[0]) / real'(granted[0] + granted[1] > 0 ? granted[0] + granted[1] : 1);
    $display("crd_drr_quantum: DRAIN_RATE %0d, granted %0d cells to quantum %0d and %0d to quantum %0d, share %.3f against %.3f",
             env.drain_rate, granted[0], BIG, granted[1], SMALL, share, SHARE);
    // the bucket is the bottleneck, and it holds at most 64 tokens
    if (granted[0] + granted[1] < CYCLES * env.drain_rate / 1024 / 2)
      env.fail($sformatf("only %0d cells granted in %0d cycles", granted[0] + granted[1], CYCLES));
    if (granted[0] + granted[1] > CYCLES * env.drain_rate / 1024 + 64)
      env.fail($sformatf("%0d cells granted in %0d cycles, beyond the token bucket",
                         granted[0] + granted[1], CYCLES));
    if (share < SHARE - TOLERANCE || share > SHARE + TOLERANCE)
      env.fail($sformatf("share of the quantum-%0d window is %.3f, expected %.3f within %.3f", BIG,
                         share, SHARE, TOLERANCE));
    env.finish();
    $finish;
  end

  initial begin
    #(10 * (WARMUP + CYCLES + 2000));
    $fatal(1, "watchdog timeout");
  end

endmodule
