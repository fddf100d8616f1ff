// rsf_crd taking control cells of fifteen peers at the plane rate beside pops, appends and gos
module tb_crd_ctl_burst;
  import crd_tb_pkg::*;

  localparam int EP_ID = 6;
  localparam int BURST_CYCLES = 20000;
  // Fifteen peers a cell every 62 to 78 cycles keep the planes near four
  // control cells per 18 cycles, the most they carry.
  localparam int CTL_MIN = 62;
  localparam int CTL_MAX = 78;
  localparam int APPEND_GAP = 4;
  localparam int VOQ_PKTS = 6;
  localparam int PKT_MAX = 3;
  // A grant is applied within this many cycles of its delivery, with room
  // for a VOQ update or a refresh to bring the hint up to date.
  localparam int APPLY_LAG = 256;
  localparam int MIN_FULL_WINDOWS = 200;

  `include "crd_bench.svh"
  `include "unit_end.svh"

  crd_env env;

  int delivered[RSF_NUM_EP];
  int updates[RSF_NUM_EP];
  int allowed_since[RSF_NUM_VOQ];
  int pop_updates;
  int appends;
  int full_windows;
  int lagging;
  int refused_settled;
  int go_settled;
  int rx_times[$];
  int total;

  // A go the model allowed for the whole lag must be answered ok.
  int go_voq_q;
  int go_since_q;

  task automatic step(bit host);
    int v;

    env.run(1);

    // cells the unit takes at the coming edge and the peer updates it reports
    if (bus.spr_ctl_rx_valid) begin
      delivered[int'(bus.spr_ctl_rx_src)]++;
      rx_times.push_back(env.cycle);
      while (rx_times.size() != 0 && env.cycle - rx_times[0] >= RSF_CELL_BEATS)
        void'(rx_times.pop_front());
      if (rx_times.size() == RSF_NUM_PLANES) full_windows++;
    end
    if (bus.crd_peer_upd_valid) updates[int'(bus.crd_peer_upd_peer)]++;

    // the ingress reports every cell taken off a queue
    for (v = 0; v < RSF_NUM_VOQ; v++)
      if (env.last_pop[v] == env.cycle && env.in_flight[v]) begin
        env.send_update(v, 0);
        pop_updates++;
      end

    // appends of the host, one every few cycles on a random flow
    if (host && env.cycle % APPEND_GAP == 0) begin
      int p;
      do p = int'($urandom_range(RSF_NUM_EP - 1)); while (p == EP_ID);
      v = p * RSF_NUM_CLASSES + int'($urandom_range(RSF_NUM_CLASSES - 1));
      if (env.pkts[v].size() < VOQ_PKTS) begin
        env.add_packet(v, rand_range(1, PKT_MAX));
        appends++;
      end
    end

    // go requests, taken before the go restarts the count below
    if (bus.spr_go_valid) begin
      go_voq_q = int'(bus.spr_go_voq);
      go_since_q = allowed_since[go_voq_q];
    end

    // A flow that the model has allowed to start for the whole lag holds
    // every grant it needs, so the hint must show it.
    for (v = 0; v < RSF_NUM_VOQ; v++) begin
      // A go and a one-cell packet can pass between two looks, so a recent go
      // restarts the count as well.
      if (!env.go_allowed(v) || env.cycle - env.src_event[v] <= SETTLE ||
          (env.go_voq == v && env.cycle - env.go_cycle <= RSF_GO_LAT + 1))
        allowed_since[v] = -1;
      else if (allowed_since[v] < 0) allowed_since[v] = env.cycle;
      if (allowed_since[v] >= 0 && env.cycle - allowed_since[v] > APPLY_LAG && !bus.crd_voq_elig[v]) begin
        lagging++;
        if (lagging <= 10)
          env.fail($sformatf("VOQ %0d allowed by its grants for %0d cycles and not eligible", v,
                             env.cycle - allowed_since[v]));
      end
    end

    // go answers against the model state at the request
    if (bus.crd_go_done && go_since_q >= 0 && env.cycle - RSF_GO_LAT - go_since_q > APPLY_LAG) begin
      go_settled++;
      if (!bus.crd_go_ok) begin
        refused_settled++;
        env.fail($sformatf("VOQ %0d go refused, its grants covered the packet for %0d cycles", go_voq_q,
                           env.cycle - RSF_GO_LAT - go_since_q));
      end
    end
  endtask

  initial begin
    env = new(bus, "crd_ctl_burst");
    env.ep_id = EP_ID;
    env.ep_count = RSF_NUM_EP;
    env.peer_en = 16'hFFFF;
    env.class_mode = {RSF_MODE_BE, RSF_MODE_BE, RSF_MODE_GC, RSF_MODE_GC};
    env.plane_rate = 1;
    env.lat_min = 20;
    env.lat_max = 60;
    env.spray_min = 4;
    env.spray_max = 5;
    env.ready_pct = 90;
    foreach (allowed_since[v]) allowed_since[v] = -1;
    go_since_q = -1;
    env.reset_and_enable(10);
    repeat (env.quiet_len + 1500) step(0);

    // Syncs of every window come first at the usual cell rate, because a
    // sync burst loads the destination pipeline, not the source one.
    env.peer_ctl_min = CTL_MIN;
    env.peer_ctl_max = CTL_MAX;
    repeat (BURST_CYCLES) step(1);

    // Peers fall silent so that every cell delivered gets its update.
    for (int p = 0; p < RSF_NUM_EP; p++) env.peers[p].auto_ctl = 0;
    repeat (400) step(0);

    total = 0;
    foreach (delivered[p]) total += delivered[p];
    $display("%0d control cells delivered, %0d cycles with four in 18, %0d pop updates, %0d appends, %0d goes checked",
             total, full_windows, pop_updates, appends, go_settled);
    if (full_windows < MIN_FULL_WINDOWS)
      env.fail($sformatf("only %0d cycles saw four control cells in 18", full_windows));
    for (int p = 0; p < RSF_NUM_EP; p++) begin
      if (p == EP_ID) continue;
      if (delivered[p] == 0) env.fail($sformatf("no control cell from peer %0d", p));
      if (updates[p] != delivered[p])
        env.fail($sformatf("peer %0d: %0d control cells delivered, %0d peer updates", p, delivered[p],
                           updates[p]));
    end
    if (env.exp_stale != 0) env.fail($sformatf("%0d stale cells in a stream without loss", env.exp_stale));
    if (env.pkts_sent == 0) env.fail("no packet sent");
    if (lagging != 0) env.fail($sformatf("%0d cycles of a flow lagging its grants", lagging));
    env.finish();
    $finish;
  end

  initial watchdog(60000);

endmodule
