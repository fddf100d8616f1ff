// Refresh toward fifteen peers while credit data fills every plane slot
module tb_crd_refresh_load;
  import crd_tb_pkg::*;

  localparam int EP_ID = 0;
  localparam int REFRESH = 320;
  localparam int SETTLE_PERIODS = 4;
  localparam int MEASURE_PERIODS = 40;
  localparam int APPEND_GAP = 8;
  localparam int VOQ_PKTS = 4;
  localparam int PKT_MAX = 6;

  `include "crd_bench.svh"
  `include "unit_end.svh"

  crd_env env;

  bit measuring;
  int last_taken[RSF_NUM_EP];
  int widest[RSF_NUM_EP];
  int widest_end[RSF_NUM_EP];
  int late;
  int cells;

  task automatic step(bit host);
    env.run(1);

    // cells the unit hands over at this edge
    if (measuring && bus.crd_ctl_valid && bus.spr_ctl_ready) begin
      int p = int'(bus.crd_ctl_peer);
      int gap = env.cycle - last_taken[p];
      cells++;
      if (gap > widest[p]) begin
        widest[p] = gap;
        widest_end[p] = env.cycle;
      end
      if (gap > REFRESH) late++;
      last_taken[p] = env.cycle;
    end

    // the host keeps every flow backlogged, so grants and requests keep
    // queueing cells besides the refresh
    if (host && env.cycle % APPEND_GAP == 0) begin
      int p;
      int v;
      do p = int'($urandom_range(RSF_NUM_EP - 1)); while (p == EP_ID);
      v = p * RSF_NUM_CLASSES + int'($urandom_range(RSF_NUM_CLASSES - 1));
      if (env.pkts[v].size() < VOQ_PKTS) env.add_packet(v, rand_range(1, PKT_MAX));
    end
  endtask

  initial begin
    env = new(bus, "crd_refresh_load");
    env.ep_id = EP_ID;
    env.ep_count = RSF_NUM_EP;
    env.peer_en = 16'hFFFF;
    env.refresh = REFRESH;
    env.class_mode = {RSF_MODE_BE, RSF_MODE_BE, RSF_MODE_GC, RSF_MODE_GC};
    env.plane_rate = 1;
    env.loaded_planes = 1;
    env.lat_min = 20;
    env.lat_max = 60;
    env.reset_and_enable(10);
    repeat (env.quiet_len + SETTLE_PERIODS * REFRESH) step(1);

    // From here every enabled peer must get a control cell at least every
    // REFRESH cycles, whatever else is queued.
    for (int p = 0; p < RSF_NUM_EP; p++) begin
      last_taken[p] = env.cycle;
      widest[p] = 0;
    end
    measuring = 1;
    repeat (MEASURE_PERIODS * REFRESH) step(1);
    measuring = 0;

    for (int p = 0; p < RSF_NUM_EP; p++) begin
      if (p == EP_ID) continue;
      if (env.cycle - last_taken[p] > widest[p]) begin
        widest[p] = env.cycle - last_taken[p];
        widest_end[p] = env.cycle;
      end
      $display("peer %0d: widest gap between control cells %0d cycles, ending at cycle %0d", p,
               widest[p], widest_end[p]);
      if (widest[p] > REFRESH)
        env.fail($sformatf("peer %0d went %0d cycles without a control cell, REFRESH %0d", p,
                           widest[p], REFRESH));
    end
    $display("%0d control cells in %0d cycles, %0d gaps over REFRESH, %0d packets sent", cells,
             MEASURE_PERIODS * REFRESH, late, env.pkts_sent);
    if (env.pkts_sent == 0) env.fail("no packet sent");
    env.finish();
    $finish;
  end

  initial watchdog(2 * (RSF_DEF_QUIET + (SETTLE_PERIODS + MEASURE_PERIODS) * REFRESH));

endmodule
