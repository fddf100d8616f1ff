// The plane of a scheduled flow dies under mixed load: missed slots and full-VOQ drops are counted, tready is never held

module tb_top_sched_plane_down;
  import rsf_tb_pkg::*;

  localparam int SOURCE = 0;
  localparam int SINK = 2;
  localparam int PLANE = 1;
  localparam int SLOT_STEP = 4;
  localparam int SLOT_PERIOD = SLOT_STEP * RSF_SLOT_CYCLES;
  localparam int VOQ_CAP = 128;
  localparam int SLOW_GAP = 160;
  localparam int FAST_GAP = 24;
  localparam int MISS_SLOTS = 100;
  localparam int RATE_WINDOW = 12_288;
  localparam int MIN_CAP_DROPS = 50;
  localparam real TARGET_GBPS = 4.0;

  rsf_packet sched_packets[$];
  bit feeding;
  int gap = SLOW_GAP;

  // Cells of the scheduled VOQ as the host filled it and the planes took cells out of it
  int occupancy;
  int cap_drops;
  bit watching;

  initial if (tb_top.h.selected("top_sched_plane_down")) begin
    wait (feeding);
    while (feeding) begin
      sched_packets.push_back(tb_top.h.drv[SOURCE].send(SINK, tb_top.env.SCHED_CLASS, RSF_CELL_BYTES));
      tb_top.h.wait_cycles(gap);
    end
  end

  // A single-cell packet that would take the VOQ past VOQ_CAP is dropped at tlast. The cells that
  // left are those seen at a plane input, dead or alive, so while the plane is down the count is
  // exact, and before that the VOQ stays far below its cap.
  initial if (tb_top.h.selected("top_sched_plane_down")) begin
    int next;
    int scan;
    int left;
    int accepted;
    next = 0;
    scan = 0;
    left = 0;
    accepted = 0;
    wait (watching);
    forever begin
      @(posedge tb_top.h.clk);
      #1;
      while (scan < tb_top.h.model.sched_list.size()) begin
        if (tb_top.h.model.sched_list[scan].src == SOURCE) left++;
        scan++;
      end
      while (next < sched_packets.size() && sched_packets[next].accept_time != 0) begin
        automatic rsf_packet p = sched_packets[next];
        if (accepted - left - tb_top.h.model.sched_lost + 1 > VOQ_CAP) begin
          p.must_lose = 1;
          p.loss_reason = "scheduled VOQ at its cap";
          tb_top.h.model.exp_drop[SOURCE][RSF_DROP_ING_SCHED_CAP]++;
          tb_top.h.model.packets_in[SOURCE]--;
          cap_drops++;
        end else accepted++;
        next++;
      end
      occupancy = accepted - left - tb_top.h.model.sched_lost;
    end
  end

  task automatic read_miss(output bit [31:0] value);
    tb_top.h.read_reg(SOURCE, RSF_REG_DROP_BASE + 16'(4 * RSF_DROP_TX_SCHED_MISS), value);
  endtask

  initial if (tb_top.h.selected("top_sched_plane_down")) begin
    longint kill_time;
    longint down_time;
    longint start;
    longint first_read;
    longint base_bytes[TB_NUM_EP];
    bit [31:0] value;
    bit [31:0] miss_before;
    bit [31:0] miss_after;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 900_000;

    // One slot in four on the plane, and a small VOQ cap so that the cell buffer never fills
    tb_top.env.delay = RSF_DEF_DELAY;
    for (int s = 1; s < RSF_SLOTS; s += SLOT_STEP)
    tb_top.env.wanted[SOURCE].entry[PLANE][s] = tb_top.env.entry(SINK, tb_top.env.SCHED_CLASS);
    tb_top.env.setup();
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.write_reg(e, RSF_REG_VOQ_CAP, VOQ_CAP);

    fork
      tb_top.h.keep_loaded(16'hF, 6, 4'h7);
    join_none
    watching = 1;
    feeding = 1;
    tb_top.h.wait_cycles(6_000);
    if (tb_top.h.model.sched_list.size() == 0)
      tb_top.h.sb.error("no scheduled cell entered a plane before the kill");

    // Scheduled cells inside the plane die with it and are counted nowhere
    tb_top.h.kill_mid_packet(PLANE, 4_000, kill_time);
    foreach (tb_top.h.model.sched_list[i])
    if (tb_top.h.model.sched_list[i].verdict == SCHED_IN_FLIGHT &&
        tb_top.h.model.sched_list[i].plane == PLANE)
      tb_top.h.model.judge(tb_top.h.model.sched_list[i], SCHED_EITHER, -1);

    // Once the source has taken the plane down its VOQ only fills
    start = tb_top.h.cycle;
    do begin
      tb_top.h.wait_cycles(16);
      tb_top.h.read_reg(SOURCE, RSF_REG_STATUS, value);
    end while (value[RSF_STATUS_PLANE_UP_LO+PLANE] && tb_top.h.cycle - start < 4 * tb_top.h.cfg.ka_timeout);
    if (value[RSF_STATUS_PLANE_UP_LO+PLANE])
      tb_top.h.sb.error($sformatf("ep%0d: plane %0d still up %0d cycles after it died", SOURCE, PLANE,
                                  tb_top.h.cycle - kill_time));
    down_time = tb_top.h.cycle;
    $display("ep%0d: plane %0d down by cycle %0d, %0d cycles after the kill, %0d cells queued",
             SOURCE, PLANE, down_time, down_time - kill_time, occupancy);
    gap = FAST_GAP;

    // Every slot of the calendar is missed and counted while the VOQ holds a cell. Both reads start
    // a whole number of calendar periods apart, so they see the counter at the same slot phase.
    while (occupancy < 2) tb_top.h.wait_cycles(1);
    tb_top.h.wait_cycles(SLOT_PERIOD);
    first_read = tb_top.h.cycle;
    read_miss(miss_before);
    while (tb_top.h.cycle < first_read + MISS_SLOTS * SLOT_PERIOD) tb_top.h.wait_cycles(1);
    read_miss(miss_after);
    $display("ep%0d: TX_SCHED_MISS went from %0d to %0d over %0d calendar slots", SOURCE, miss_before,
             miss_after, MISS_SLOTS);
    if (miss_after - miss_before < MISS_SLOTS - 1 || miss_after - miss_before > MISS_SLOTS + 1)
      tb_top.h.sb.error($sformatf("ep%0d: %0d missed slots counted over %0d slots of a down plane",
                                  SOURCE, miss_after - miss_before, MISS_SLOTS));

    // Credit traffic keeps its rate on three planes with the scheduled VOQ full
    start = tb_top.h.cycle;
    while (occupancy < VOQ_CAP && tb_top.h.cycle - start < 20_000) tb_top.h.wait_cycles(16);
    if (occupancy < VOQ_CAP)
      tb_top.h.sb.error($sformatf("the scheduled VOQ holds only %0d cells", occupancy));
    for (int e = 0; e < TB_NUM_EP; e++) base_bytes[e] = tb_top.h.rx_bytes[e];
    tb_top.h.wait_cycles(RATE_WINDOW);
    for (int e = 0; e < TB_NUM_EP; e++) begin
      automatic real rate = tb_top.h.gbps(tb_top.h.rx_bytes[e] - base_bytes[e], RATE_WINDOW);
      $display("ep%0d: %0.2f Gb/s delivered over %0d cycles with plane %0d down", e, rate,
               RATE_WINDOW, PLANE);
      if (rate < TARGET_GBPS)
        tb_top.h.sb.error($sformatf("ep%0d: %0.2f Gb/s with plane %0d down, target %0.1f", e, rate,
                                    PLANE, TARGET_GBPS));
    end
    $display("%0d scheduled packets dropped at the VOQ cap so far", cap_drops);
    if (cap_drops < MIN_CAP_DROPS)
      tb_top.h.sb.error($sformatf("only %0d scheduled packets met the VOQ cap", cap_drops));

    // The plane comes back and the queued cells leave in their slots
    gap = SLOW_GAP;
    tb_top.h.plane[PLANE].revive();
    $display("plane %0d revived at cycle %0d", PLANE, tb_top.h.cycle);
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.wait_planes(e, 4'hF, 20_000);
    start = tb_top.h.cycle;
    while (occupancy > 0 && tb_top.h.cycle - start < 3 * VOQ_CAP * SLOT_PERIOD) tb_top.h.wait_cycles(64);
    if (occupancy > 0)
      tb_top.h.sb.error($sformatf("%0d scheduled cells still queued after the plane came back", occupancy));
    feeding = 0;
    tb_top.h.load_on = 0;

    tb_top.env.drain();
    read_miss(value);
    $display("ep%0d: TX_SCHED_MISS %0d in all", SOURCE, value);
    tb_top.h.model.free_mask[SOURCE][RSF_DROP_TX_SCHED_MISS] = 1;
    tb_top.env.close("top_sched_plane_down", 0, 10);
  end
endmodule
