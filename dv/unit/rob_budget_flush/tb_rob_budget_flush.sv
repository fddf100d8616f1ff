// rsf_rob keeps to its descriptor budget, and owed flushes leave the gap scan in turn
module tb_rob_budget_flush;
  import rob_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  rob_if bus (.clk(clk));
  rob_harness harness (.bus(bus));

  rob_env env;

  `include "unit_end.svh"

  // Eight places in the descriptor queue, one of them kept spare
  localparam int DescBudget = 7;
  localparam int GapWindows = 56;
  localparam int SpareFirst = GapWindows;
  localparam int StepGap = 24;

  bit order_check;
  int last_skip = -1;
  int passed_over;
  int ordered_skips;
  int open_at[RSF_NUM_WIN];

  // The credit unit reports a next_seq the window has not reached, and nothing is held
  function automatic bit gap_open(int w);
    int ahead;
    if (!env.synced[w] || env.held[w].size() != 0 || env.flush_due[w] != 0) return 0;
    ahead = seq_dist(env.expected[w], env.src_next[w]);
    return ahead != 0 && ahead < RSF_SEQ_HALF;
  endfunction

  // Descriptors the model says the unit owes the host right now
  function automatic int model_owed();
    int owed = 0;
    for (int w = 0; w < RSF_NUM_WIN; w++) begin
      int next = env.expected[w];
      owed += env.flush_due[w];
      if (env.flush_due[w] == 0 && gap_open(w)) owed++;
      while (env.held[w].exists(next)) begin
        owed++;
        next = seq_add(next, 1);
      end
    end
    return owed;
  endfunction

  // Gap age per window, in cycles of the model
  always @(posedge clk) begin
    if (env != null)
      for (int w = 0; w < RSF_NUM_WIN; w++) begin
        if (!gap_open(w)) open_at[w] = -1;
        else if (open_at[w] < 0) open_at[w] = env.cycle;
      end
  end

  // Every timed-out gap the scan walks past must be skipped on the way
  always @(posedge clk) begin
    if (order_check && bus.rob_rel_valid && bus.rsm_rel_ready && bus.rob_rel_null && !bus.rob_rel_flush) begin
      automatic int w = int'(bus.rob_rel_win);
      if (last_skip >= 0)
        for (int v = (last_skip + 1) % RSF_NUM_WIN; v != w; v = (v + 1) % RSF_NUM_WIN)
          if (gap_open(v)) begin
            env.fail($sformatf("scan went from window %0d to %0d past the timed-out gap of window %0d",
                               last_skip, w, v));
            passed_over++;
          end
      last_skip = w;
      ordered_skips++;
    end
  end

  // The host stopped long enough for the unit to settle. It now takes one
  // descriptor per cycle, and the queue must have held exactly the budget.
  task automatic check_budget(string where);
    int owed = model_owed();
    int expected_burst = owed > DescBudget ? DescBudget : owed;
    int burst = 0;
    if (owed <= DescBudget)
      env.fail($sformatf("%s: only %0d descriptors owed, too few to fill the budget", where, owed));
    env.rel_ready_pct = 100;
    for (int k = 0; k < 4 * DescBudget; k++) begin
      env.run(1);
      if (!bus.rob_rel_valid) break;
      burst++;
    end
    env.rel_ready_pct = 0;
    if (burst != expected_burst)
      env.fail($sformatf("%s: %0d descriptors waited for the stopped host, the budget allows %0d", where, burst,
                         expected_burst));
    $display("rob_budget_flush: %s, %0d descriptors waited for the stopped host", where, burst);
  endtask

  // Take a single descriptor
  task automatic take_one();
    env.rel_ready_pct = 100;
    env.run(1);
    env.rel_ready_pct = 0;
  endtask

  initial begin
    int spare;
    int opened;

    env = new(bus, "rob_budget_flush");
    env.gap_timeout = 1000;
    env.ctl_period = 0;
    env.reset_and_enable();

    // In-order cells of one window pile up behind a stopped host
    env.rel_ready_pct = 0;
    env.open_window(0, 4000);
    env.run(1200);
    env.send_new = 0;
    env.run(400);
    check_budget("released cells");
    env.rel_ready_pct = 100;
    env.run(600);

    // Windows 1 to 55 open, and their senders lose every cell
    for (int w = 1; w < GapWindows; w++) env.open_window(w, (w * 331) % 4096);
    env.run(GapWindows * 20);
    if (env.sync_q_win.size() != 0 || env.sync_out >= 0) env.fail("windows still opening");
    env.loss_pct = 100;
    env.send_pct = 10;
    env.send_new = 1;
    env.run(150);
    env.send_new = 0;
    opened = env.cycle;

    // Let next_seq reach every window and the scan see each gap, then stop
    // the host and fill the budget with the flushes of the spare windows
    // well before the first gap times out
    env.run(400);
    env.rel_ready_pct = 0;
    for (int w = SpareFirst; w < SpareFirst + DescBudget; w++) env.sync(w, 0);
    env.run(200);
    if (env.cycle - opened > env.gap_timeout - 200) env.fail("budget filled too late for the scenario");

    // Every gap times out while the scan is held by the budget
    env.run(env.gap_timeout + 200);
    for (int w = 0; w < GapWindows; w++)
      if (!gap_open(w)) env.fail($sformatf("window %0d has no gap to skip", w));
      else if (env.cycle - open_at[w] < env.gap_timeout + 300)
        env.fail($sformatf("gap of window %0d opened too late for the scenario", w));
    order_check = 1;
    check_budget("spare flushes");

    // One descriptor at a time, with a spare window's sync before every
    // fourth. Each take frees one place of the budget, which goes to the owed
    // flush if there is one and otherwise to the next scan step.
    spare = SpareFirst;
    for (int step = 0; step < 2 * GapWindows && ordered_skips < GapWindows; step++) begin
      if (step % 4 == 0 && env.flush_due[spare] == 0) begin
        env.sync(spare, 0);
        spare = spare == RSF_NUM_WIN - 1 ? SpareFirst : spare + 1;
      end
      env.run(StepGap);
      take_one();
    end
    if (ordered_skips < GapWindows)
      env.fail($sformatf("only %0d of %0d gaps skipped one descriptor at a time", ordered_skips, GapWindows));
    $display("rob_budget_flush: %0d gap skips in scan order, %0d timed-out gaps passed over", ordered_skips,
             passed_over);
    order_check = 0;

    env.rel_ready_pct = 70;
    env.drain_all();
    env.finish();
    $finish;
  end

  initial watchdog(40000);

endmodule
