// Control cells to every peer while the transmit link dies on the only plane one peer hears on
module tb_crd_dead_link_lone_plane;
  import crd_tb_pkg::*;

  localparam int EP_ID = 0;
  localparam int LONE = 1;
  localparam int REFRESH = 400;
  localparam int APPEND_GAP = 8;
  localparam int VOQ_PKTS = 4;
  localparam int PKT_MAX = 6;
  localparam int DOWN_CYCLES = 400;

  // Same bound as crd_dead_link. Only the lone peer has no other plane, so
  // the other peers must not wait for its plane to go down.
  localparam int GAP_LIMIT = REFRESH + CREDIT_WAIT + RSF_CELL_BEATS;

  `include "crd_bench.svh"
  `include "unit_end.svh"

  crd_env env;

  int ka_timeout[2] = '{1024, 2560};
  int dead;
  bit measuring;
  int last_taken[RSF_NUM_EP];
  int widest[RSF_NUM_EP];
  int widest_end[RSF_NUM_EP];
  int lone_offer;
  int lone_offer_longest;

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
    end

    // how long one offer to the lone peer sits on the dead plane
    if (measuring && bus.crd_ctl_valid && int'(bus.crd_ctl_peer) == LONE &&
        bus.crd_ctl_plane_mask == 4'(1 << dead)) begin
      lone_offer++;
      if (lone_offer > lone_offer_longest) lone_offer_longest = lone_offer;
    end else begin
      lone_offer = 0;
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
    lone_offer_longest = 0;
    measuring = 1;
  endtask

  task automatic end_measure(int ka);
    measuring = 0;
    $display("KA_TIMEOUT %0d: longest offer to peer %0d resting on plane %0d alone: %0d cycles", ka,
             LONE, dead, lone_offer_longest);
    for (int p = 0; p < env.ep_count; p++) begin
      if (p == EP_ID) continue;
      note_gap(p, env.cycle - last_taken[p]);
      $display("KA_TIMEOUT %0d, peer %0d: widest gap %0d cycles, ending at cycle %0d", ka, p,
               widest[p], widest_end[p]);
      if (p != LONE && widest[p] > GAP_LIMIT)
        env.fail($sformatf("KA_TIMEOUT %0d: peer %0d went %0d cycles without a control cell, limit %0d",
                           ka, p, widest[p], GAP_LIMIT));
    end
  endtask

  task automatic set_planes(logic [3:0] planes);
    logic [3:0] previous = env.plane_active;
    bus.spr_plane_active  = planes;
    bus.spr_plane_rx_mask = planes;
    env.plane_active = previous | planes;
    repeat (4) step(1);
    env.plane_active = planes;
  endtask

  initial begin
    env = new(bus, "crd_dead_link_lone_plane");
    env.ep_id = EP_ID;
    env.ep_count = 4;
    env.peer_en = 16'h000F;
    env.refresh = REFRESH;
    env.class_mode = {RSF_MODE_BE, RSF_MODE_BE, RSF_MODE_GC, RSF_MODE_GC};
    env.plane_rate = 1;
    env.loaded_planes = 1;
    env.lat_min = 20;
    env.lat_max = 200;
    dead = int'($urandom_range(RSF_NUM_PLANES - 1));
    env.peers[LONE].rx_mask = 1 << dead;
    env.reset_and_enable(10);

    // Traffic on every plane once the quiet period is over
    while (bus.crd_quiet) step(0);

    // The link to the lone peer's plane dies, and KA_TIMEOUT later the plane
    // goes down. It comes back healthy after a while.
    foreach (ka_timeout[k]) begin
      repeat (rand_range(3000, 5000)) step(1);
      start_measure();
      if (env.rx_mask_seen[LONE] != (1 << dead))
        env.fail($sformatf("peer %0d receive mask %b, expected only plane %0d",
                           LONE, 4'(env.rx_mask_seen[LONE]), dead));
      env.dead_plane = dead;
      env.dead_since = env.cycle;
      $display("[%0d] link to plane %0d dead, peer %0d hears only there, KA_TIMEOUT %0d",
               env.cycle, dead, LONE, ka_timeout[k]);
      repeat (ka_timeout[k]) step(1);
      set_planes(4'hF & ~(4'b1 << dead));
      repeat (DOWN_CYCLES) step(1);
      env.dead_plane = -1;
      set_planes(4'hF);
      repeat (2 * REFRESH) step(1);
      end_measure(ka_timeout[k]);
    end

    if (env.pkts_sent == 0) env.fail("no packet sent");
    env.finish();
    $finish;
  end

  initial watchdog(60000);

endmodule
