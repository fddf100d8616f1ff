// rsf_crd taking control cells with four request lanes each at the plane rate while windows sync
module tb_crd_dst_burst;
  import crd_tb_pkg::*;

  localparam int EP_ID = 9;
  localparam int BURST_CYCLES = 12000;
  // Fifteen peers a cell every 62 to 78 cycles keep the planes near four
  // control cells per 18 cycles, the most they carry.
  localparam int CTL_MIN = 62;
  localparam int CTL_MAX = 78;
  localparam int FLOW_PKTS = 3;
  localparam int PKT_MAX = 4;
  localparam int MIN_FULL_WINDOWS = 200;
  localparam int MIN_FOUR_LANES = 1000;
  localparam int MIN_CHANGED_LANES = 500;

  `include "crd_bench.svh"
  `include "unit_end.svh"

  crd_env env;

  int delivered[RSF_NUM_EP];
  int updates[RSF_NUM_EP];
  int rx_times[$];
  int full_windows;
  int four_lanes;
  int changed_lanes;
  int checked;
  int total;

  // last request lane delivered per window: {valid, sync, epoch, next}
  bit last_valid[RSF_NUM_WIN];
  bit last_sync[RSF_NUM_WIN];
  int last_epoch[RSF_NUM_WIN];
  int last_next[RSF_NUM_WIN];

  task automatic step(bit traffic);
    env.run(1);

    // cells the unit takes at the coming edge and the peer updates it reports
    if (bus.spr_ctl_rx_valid) begin
      automatic crd_msg m = new();
      automatic int p = int'(bus.spr_ctl_rx_src);
      automatic int lanes = 0;
      m.unpack(bus.spr_ctl_rx_payload);
      delivered[p]++;
      for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
        automatic int w = p * RSF_NUM_CLASSES + c;
        if (!m.req_valid[c]) continue;
        lanes++;
        if (last_valid[w] && last_next[w] != m.req_next[c]) changed_lanes++;
        last_valid[w] = 1;
        last_sync[w] = m.req_sync[c];
        last_epoch[w] = m.req_epoch[c];
        last_next[w] = m.req_next[c];
      end
      if (lanes == RSF_NUM_CLASSES) four_lanes++;
      rx_times.push_back(env.cycle);
      while (rx_times.size() != 0 && env.cycle - rx_times[0] >= RSF_CELL_BEATS)
        void'(rx_times.pop_front());
      if (rx_times.size() == RSF_NUM_PLANES) full_windows++;
    end
    if (bus.crd_peer_upd_valid) updates[int'(bus.crd_peer_upd_peer)]++;

    // Every flow of every peer keeps packets queued, so all four lanes of a
    // cell are valid and their next_seq moves as cells are sent.
    if (traffic && env.cycle % 16 == 0)
      for (int p = 0; p < RSF_NUM_EP; p++) begin
        if (p == EP_ID) continue;
        for (int c = 0; c < RSF_NUM_CLASSES; c++)
          if (env.peers[p].s_pkts[c].size() < FLOW_PKTS)
            env.peers[p].s_pkts[c].push_back(rand_range(1, PKT_MAX));
      end
  endtask

  initial begin
    env = new(bus, "crd_dst_burst");
    env.ep_id = EP_ID;
    env.ep_count = RSF_NUM_EP;
    env.peer_en = 16'hFFFF;
    env.class_mode = {RSF_MODE_BE, RSF_MODE_BE, RSF_MODE_GC, RSF_MODE_GC};
    env.plane_rate = 1;
    env.lat_min = 20;
    env.lat_max = 60;
    env.spray_min = 4;
    env.spray_max = 5;
    foreach (last_valid[w]) last_valid[w] = 0;
    env.reset_and_enable(10);

    // The burst starts with the quiet period, so the syncs of all 60 windows
    // are taken at the full rate too.
    env.peer_ctl_min = CTL_MIN;
    env.peer_ctl_max = CTL_MAX;
    repeat (env.quiet_len + BURST_CYCLES) step(1);

    // Peers fall silent so that every cell delivered is taken.
    for (int p = 0; p < RSF_NUM_EP; p++) env.peers[p].auto_ctl = 0;
    repeat (600) step(0);

    total = 0;
    foreach (delivered[p]) total += delivered[p];
    $display("%0d control cells delivered, %0d with four lanes, %0d lanes changed, %0d cycles with four in 18",
             total, four_lanes, changed_lanes, full_windows);
    if (full_windows < MIN_FULL_WINDOWS)
      env.fail($sformatf("only %0d cycles saw four control cells in 18", full_windows));
    if (four_lanes < MIN_FOUR_LANES)
      env.fail($sformatf("only %0d control cells carried four request lanes", four_lanes));
    if (changed_lanes < MIN_CHANGED_LANES)
      env.fail($sformatf("only %0d request lanes changed next_seq", changed_lanes));

    // no cell lost
    for (int p = 0; p < RSF_NUM_EP; p++) begin
      if (p == EP_ID) continue;
      if (delivered[p] == 0) env.fail($sformatf("no control cell from peer %0d", p));
      if (updates[p] != delivered[p])
        env.fail($sformatf("peer %0d: %0d control cells delivered, %0d taken", p, delivered[p], updates[p]));
    end

    // The last request of every synced flow is what rob sees of its window.
    checked = 0;
    for (int w = 0; w < RSF_NUM_WIN; w++) begin
      if (w / RSF_NUM_CLASSES == EP_ID || !last_valid[w] || last_sync[w]) continue;
      if (!env.syn_obs[w]) begin
        env.fail($sformatf("window %0d not synced after the burst", w));
        continue;
      end
      checked++;
      if (env.next_obs[w] != last_next[w])
        env.fail($sformatf("window %0d shows next_seq %0d, its last request carried %0d", w,
                           env.next_obs[w], last_next[w]));
    end
    $display("%0d windows checked against their last request", checked);
    if (checked < 50) env.fail($sformatf("only %0d windows ended on a request", checked));
    env.finish();
    $finish;
  end

  initial watchdog(40000);

endmodule
