// rsf_crd taking control cells of fifteen peers during the flush walk of a lost peer
module tb_crd_flush_lanes;
  import crd_tb_pkg::*;

  localparam int EP_ID = 5;
  localparam int LOST = 2;
  localparam int REFRESH = 360;
  localparam int TICK = REFRESH - 63;
  localparam int LOSS_TICKS = 6;
  localparam int PKT_MIN = 16;
  localparam int PKT_MAX = 32;
  localparam int VOQ_PKTS = 8;
  // rsf_ing shows a flush step two cycles after it is made, and steps are
  // at least two cycles apart.
  localparam int UPD_LAT = 2;
  localparam int STEP_GAP = 2;
  localparam int URGENT = 8;
  localparam int MIN_CELLS_DURING_WALK = 40;

  `include "crd_bench.svh"
  `include "unit_end.svh"

  crd_env env;

  // flush walk: VOQ and cells left after each step, round robin over the VOQs
  int walk_voq[$];
  int walk_left[$];
  bit walked[RSF_NUM_CLASSES];
  int walk_cells;
  int walk_start;
  int walk_end;
  int last_step;
  int held_steps;

  // updates on their way out of the modeled ingress
  int due_cycle[$];
  int due_voq[$];
  int due_cells[$];
  bit due_walk[$];

  int rx_overflows;
  int ing_overflows;
  int max_queued;
  int ctl_during_walk;
  int pop_updates;

  function automatic bit is_lost_voq(int v);
    return v / RSF_NUM_CLASSES == LOST;
  endfunction

  // host traffic: two packets in three for the peer to be lost while it lives
  function automatic void host_packet(bit lost_alive);
    int v;
    if (lost_alive && $urandom_range(2) != 0)
      v = LOST * RSF_NUM_CLASSES + int'($urandom_range(RSF_NUM_CLASSES - 1));
    else begin
      int p;
      do p = int'($urandom_range(RSF_NUM_EP - 1)); while (p == EP_ID || p == LOST);
      v = p * RSF_NUM_CLASSES + int'($urandom_range(RSF_NUM_CLASSES - 1));
    end
    if (env.pkts[v].size() < VOQ_PKTS) env.add_packet(v, rand_range(PKT_MIN, PKT_MAX));
  endfunction

  // Take every packet of the lost peer that has not started off its queue and
  // line up one step per cell.
  function automatic void start_walk();
    int left[RSF_NUM_CLASSES];
    bit more = 1;
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      int v = LOST * RSF_NUM_CLASSES + c;
      left[c] = 0;
      walked[c] = !(env.in_flight[v] || env.spray_voq == v);
      if (!walked[c]) continue;
      foreach (env.pkts[v][k]) left[c] += env.pkts[v][k];
      env.pkts[v].delete();
    end
    while (more) begin
      more = 0;
      for (int c = 0; c < RSF_NUM_CLASSES; c++)
        if (left[c] != 0) begin
          left[c]--;
          walk_voq.push_back(LOST * RSF_NUM_CLASSES + c);
          walk_left.push_back(left[c]);
          more = 1;
        end
    end
    walk_cells = walk_voq.size();
    walk_start = env.cycle;
    $display("[%0d] flush walk of %0d cells starts", env.cycle, walk_cells);
  endfunction

  function automatic void queue_update(int v, int cells, bit walk);
    due_cycle.push_back(env.cycle + UPD_LAT);
    due_voq.push_back(v);
    due_cells.push_back(cells);
    due_walk.push_back(walk);
  endfunction

  // A flushing head shows as no head, with its cells left out.
  function automatic void release_updates();
    while (due_cycle.size() != 0 && due_cycle[0] <= env.cycle) begin
      int v = due_voq.pop_front();
      int cells = due_cells.pop_front();
      void'(due_cycle.pop_front());
      if (due_walk.pop_front()) begin
        env.upd_voq.push_back(v);
        env.upd_cells.push_back(cells);
        env.upd_head.push_back(0);
        env.upd_new.push_back(0);
      end else env.send_update(v, 0);
    end
  endfunction

  task automatic step();
    bit pop_now = 0;

    env.run(1);
    if (harness.dut.rx_overflow) rx_overflows++;
    if (harness.dut.ing_overflow) ing_overflows++;
    if (int'(harness.dut.u_src.u_arb.ing_count) > max_queued)
      max_queued = int'(harness.dut.u_src.u_arb.ing_count);
    if (walk_start >= 0 && walk_end < 0 && bus.spr_ctl_rx_valid) ctl_during_walk++;

    // every cell taken for sending gives an update as well
    for (int v = 0; v < RSF_NUM_VOQ; v++)
      if (env.last_pop[v] == env.cycle) begin
        queue_update(v, env.queued_cells(v), 0);
        pop_updates++;
        pop_now = 1;
      end

    // one step at most every other cycle, in a cycle without a pop, while the unit is ready
    if (walk_voq.size() != 0 && !pop_now && env.cycle - last_step >= STEP_GAP) begin
      if (bus.crd_upd_ready) begin
        queue_update(walk_voq.pop_front(), walk_left.pop_front(), 1);
        last_step = env.cycle;
        if (walk_voq.size() == 0) walk_end = env.cycle;
      end else held_steps++;
    end
    release_updates();
  endtask

  task automatic run_steps(int cycles);
    repeat (cycles) step();
  endtask

  initial begin
    env = new(bus, "crd_flush_lanes");
    env.ep_id = EP_ID;
    env.ep_count = RSF_NUM_EP;
    env.peer_en = 16'hFFFF;
    env.refresh = REFRESH;
    env.peer_ctl_min = 96;
    env.peer_ctl_max = 300;
    env.plane_rate = 1;
    env.spray_min = 4;
    env.spray_max = 5;
    walk_start = -1;
    walk_end = -1;
    last_step = -1000;
    held_steps = 0;
    rx_overflows = 0;
    ing_overflows = 0;
    max_queued = 0;
    ctl_during_walk = 0;
    pop_updates = 0;
    env.reset_and_enable(10);
    run_steps(env.quiet_len + 1500);

    // traffic until the lost peer's queues are full
    repeat (4000) begin
      if (env.cycle % 8 == 0) host_packet(1);
      step();
    end

    env.peers[LOST].silent_until = 1 << 30;
    while (!bus.crd_peer_lost[LOST] && env.cycle - env.last_accept[LOST] < (LOSS_TICKS + 2) * TICK) begin
      if (env.cycle % 8 == 0) host_packet(1);
      step();
    end
    if (!bus.crd_peer_lost[LOST]) env.fail($sformatf("peer %0d not lost", LOST));

    // The walk waits for a go on the peer that may still be answered.
    while (env.cycle - env.go_cycle <= RSF_GO_LAT + 1) step();
    start_walk();
    if (walk_cells < 4 * PKT_MIN * 2)
      env.fail($sformatf("only %0d cells queued for peer %0d, too few for a burst", walk_cells, LOST));
    while (walk_voq.size() != 0 && env.cycle - walk_start < 40 * walk_cells) begin
      if (env.cycle % 8 == 0) host_packet(0);
      step();
    end
    if (walk_voq.size() != 0) env.fail($sformatf("flush walk stuck with %0d steps left", walk_voq.size()));
    run_steps(2 * REFRESH);

    $display("walk of %0d cells took %0d cycles, %0d step cycles held, %0d control cells during it",
             walk_cells, walk_end - walk_start, held_steps, ctl_during_walk);
    $display("%0d pop updates, at most %0d updates queued in the unit", pop_updates, max_queued);
    if (rx_overflows != 0) env.fail($sformatf("%0d control cells pushed into a full queue", rx_overflows));
    if (ing_overflows != 0) env.fail($sformatf("%0d VOQ updates pushed into a full queue", ing_overflows));
    if (max_queued >= URGENT)
      env.fail($sformatf("%0d VOQ updates queued, the walk must keep the queue below %0d", max_queued,
                         URGENT));
    if (ctl_during_walk < MIN_CELLS_DURING_WALK)
      env.fail($sformatf("only %0d control cells arrived during the walk", ctl_during_walk));
    for (int c = 0; c < RSF_NUM_CLASSES; c++)
      if (walked[c] && env.pkts[LOST*RSF_NUM_CLASSES+c].size() != 0)
        env.fail($sformatf("VOQ %0d of the lost peer still queued", LOST * RSF_NUM_CLASSES + c));

    env.finish();
    $finish;
  end

  initial watchdog(60000);

endmodule
