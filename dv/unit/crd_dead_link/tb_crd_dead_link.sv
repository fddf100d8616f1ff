// Control cells to every peer while the transmit link of one plane is dead
module tb_crd_dead_link;
  import crd_tb_pkg::*;

  localparam int EP_ID = 0;
  localparam int REFRESH = 400;
  localparam int APPEND_GAP = 8;
  localparam int VOQ_PKTS = 4;
  localparam int PKT_MAX = 6;
  localparam int DOWN_CYCLES = 400;
  localparam int ROUND = 64;

  // A peer must get a control cell within REFRESH, plus the wait of the one
  // offer that is on the plane when its link dies, until rsf_spr reports it,
  // and one cell time for that offer to find a slot elsewhere.
  localparam int GAP_LIMIT = REFRESH + CREDIT_WAIT + RSF_CELL_BEATS;
  // With three peers each gets an announcement in every round. One round is
  // added for the announcement that waits on the dead plane.
  localparam int ANN_LIMIT = 2 * ROUND + CREDIT_WAIT;

  `include "crd_bench.svh"
  `include "unit_end.svh"

  crd_env env;

  int ka_timeout[2] = '{1024, 2560};
  bit measuring;
  int last_taken[RSF_NUM_EP];
  int widest[RSF_NUM_EP];
  int widest_end[RSF_NUM_EP];
  int cells;

  function automatic void note_gap(int p, int gap);
    if (gap > widest[p]) begin
      widest[p] = gap;
      widest_end[p] = env.cycle;
    end
  endfunction

  task automatic step(bit host);
    env.run(1);

    if (measuring && bus.crd_ctl_valid && bus.spr_ctl_ready) begin
      int p = int'(bus.crd_ctl_peer);
      note_gap(p, env.cycle - last_taken[p]);
      last_taken[p] = env.cycle;
      cells++;
    end

    if (host && env.cycle % APPEND_GAP == 0) begin
      int p;
      int v;
      do p = int'($urandom_range(env.ep_count - 1)); while (p == EP_ID);
      v = p * RSF_NUM_CLASSES + int'($urandom_range(RSF_NUM_CLASSES - 1));
      if (env.pkts[v].size() < VOQ_PKTS) env.add_packet(v, rand_range(1, PKT_MAX));
    end
  endtask

  task automatic start_measure();
    for (int p = 0; p < RSF_NUM_EP; p++) begin
      last_taken[p] = env.cycle;
      widest[p] = 0;
    end
    measuring = 1;
  endtask

  task automatic end_measure(string what, int limit);
    measuring = 0;
    for (int p = 0; p < env.ep_count; p++) begin
      if (p == EP_ID) continue;
      note_gap(p, env.cycle - last_taken[p]);
      $display("%s, peer %0d: widest gap %0d cycles, ending at cycle %0d", what, p, widest[p],
               widest_end[p]);
      if (widest[p] > limit)
        env.fail($sformatf("%s: peer %0d went %0d cycles without a control cell, limit %0d", what, p,
                           widest[p], limit));
    end
  endtask

  // A plane leaves the unit's view at once and the model's a few cycles
  // later, because an offer already on the plane may still be taken
  task automatic set_planes(logic [3:0] planes, bit host);
    logic [3:0] previous = env.plane_active;
    bus.spr_plane_active  = planes;
    bus.spr_plane_rx_mask = planes;
    env.plane_active = previous | planes;
    repeat (4) step(host);
    env.plane_active = planes;
  endtask

  // The link dies and KA_TIMEOUT later its plane goes down. It comes back
  // healthy after a while.
  task automatic kill_link(int plane, int ka, bit host);
    env.dead_plane = plane;
    env.dead_since = env.cycle;
    $display("[%0d] link to plane %0d dead, KA_TIMEOUT %0d", env.cycle, plane, ka);
    while (env.cycle - env.dead_since < ka && (host || bus.crd_quiet)) step(host);
    if (env.cycle - env.dead_since < ka) return;
    set_planes(4'hF & ~(4'b1 << plane), host);
    repeat (DOWN_CYCLES) step(host);
    env.dead_plane = -1;
    set_planes(4'hF, host);
  endtask

  initial begin
    env = new(bus, "crd_dead_link");
    env.ep_id = EP_ID;
    env.ep_count = 4;
    env.peer_en = 16'h000F;
    env.refresh = REFRESH;
    env.class_mode = {RSF_MODE_BE, RSF_MODE_BE, RSF_MODE_GC, RSF_MODE_GC};
    env.plane_rate = 1;
    env.loaded_planes = 1;
    env.lat_min = 20;
    env.lat_max = 200;
    env.reset_and_enable(10);

    // Announcements, with a link dying in the quiet period. The quiet period
    // ends before KA_TIMEOUT takes the plane down.
    repeat (ROUND) step(0);
    start_measure();
    repeat (rand_range(100, 300)) step(0);
    kill_link(int'($urandom_range(RSF_NUM_PLANES - 1)), ka_timeout[0], 0);
    end_measure("quiet period", ANN_LIMIT);
    env.dead_plane = -1;
    repeat (4 * REFRESH) step(1);

    // Credit traffic on every plane, with one link dying for each KA_TIMEOUT
    start_measure();
    foreach (ka_timeout[k]) begin
      repeat (rand_range(3000, 5000)) step(1);
      kill_link(int'($urandom_range(RSF_NUM_PLANES - 1)), ka_timeout[k], 1);
    end
    repeat (2 * REFRESH) step(1);
    end_measure("traffic", GAP_LIMIT);

    $display("%0d control cells taken while measuring traffic, %0d packets sent", cells,
             env.pkts_sent);
    if (env.pkts_sent == 0) env.fail("no packet sent");
    env.finish();
    $finish;
  end

  initial watchdog(60000);

endmodule
