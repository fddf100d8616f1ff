// rsf_crd with every kind of request meeting others on one window and one VOQ
module tb_crd_same_window;
  import crd_tb_pkg::*;

  localparam int BURSTS = 300;

  // stage layouts: request {valid, op, peer, argument}, written word {write, peer, word}.
  // An entry is the word of a peer with its four flows or windows, and the
  // class heads the argument.
  localparam int DST_ARG_W = RSF_CLASS_W + RSF_NUM_CLASSES * (2 + RSF_EPOCH_W + 3 * RSF_SEQ_W);
  localparam int SRC_ARG_W = RSF_CLASS_W + RSF_NUM_CLASSES * (2 + RSF_EPOCH_W + RSF_SEQ_W);
  localparam int DST_VALID = DST_ARG_W + RSF_EP_W + 3;
  localparam int SRC_VALID = SRC_ARG_W + RSF_EP_W + 3;
  localparam int DST_WORD_W = 4 * 89;
  localparam int SRC_WORD_W = 4 * 55;

  // opcodes that must meet a write of the same entry still in flight
  localparam int DST_LANE = 1;
  localparam int DST_FREE = 2;
  localparam int DST_VISIT = 3;
  localparam int SRC_GO = 1;
  localparam int SRC_ING = 2;
  localparam int SRC_GRANT = 3;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  crd_if bus (.clk(clk));
  crd_harness harness (.bus(bus));

  crd_env env;
  int dst_hits[8];
  int src_hits[8];
  int dst_next_hits[8];
  int src_next_hits[8];
  bit sampling = 0;

  // An entry at the compute stage that a write still in flight also names
  function automatic int dst_forward();
    int idx = int'(harness.dut.u_dst.s2_q[DST_ARG_W+:RSF_EP_W]);
    if (!harness.dut.u_dst.s2_q[DST_VALID]) return 0;
    if (harness.dut.u_dst.s3_q[DST_WORD_W+RSF_EP_W] &&
        int'(harness.dut.u_dst.s3_q[DST_WORD_W+:RSF_EP_W]) == idx) return 1;
    if ((harness.dut.u_dst.u_table.w1_q[DST_WORD_W+RSF_EP_W] &&
         int'(harness.dut.u_dst.u_table.w1_q[DST_WORD_W+:RSF_EP_W]) == idx) ||
        (harness.dut.u_dst.u_table.w2_q[DST_WORD_W+RSF_EP_W] &&
         int'(harness.dut.u_dst.u_table.w2_q[DST_WORD_W+:RSF_EP_W]) == idx)) return 2;
    return 0;
  endfunction

  function automatic int src_forward();
    int idx = int'(harness.dut.u_src.s2_q[SRC_ARG_W+:RSF_EP_W]);
    if (!harness.dut.u_src.s2_q[SRC_VALID]) return 0;
    if (harness.dut.u_src.s3_q[SRC_WORD_W+RSF_EP_W] &&
        int'(harness.dut.u_src.s3_q[SRC_WORD_W+:RSF_EP_W]) == idx) return 1;
    if ((harness.dut.u_src.u_table.w1_q[SRC_WORD_W+RSF_EP_W] &&
         int'(harness.dut.u_src.u_table.w1_q[SRC_WORD_W+:RSF_EP_W]) == idx) ||
        (harness.dut.u_src.u_table.w2_q[SRC_WORD_W+RSF_EP_W] &&
         int'(harness.dut.u_src.u_table.w2_q[SRC_WORD_W+:RSF_EP_W]) == idx)) return 2;
    return 0;
  endfunction

  always @(negedge clk) begin
    if (sampling) begin
      automatic int dst_op = int'(harness.dut.u_dst.s2_q[DST_VALID-1-:3]);
      automatic int src_op = int'(harness.dut.u_src.s2_q[SRC_VALID-1-:3]);
      automatic int dst_kind = dst_forward();
      automatic int src_kind = src_forward();
      if (dst_kind == 1) dst_next_hits[dst_op]++;
      if (dst_kind != 0) dst_hits[dst_op]++;
      if (src_kind == 1) src_next_hits[src_op]++;
      if (src_kind != 0) src_hits[src_op]++;
    end
  end

  initial begin
    env = new(bus, "crd_same_window");
    env.ep_id = 1;
    env.ep_count = 2;
    env.peer_en = 16'h0003;
    env.class_mode = {RSF_MODE_SCHED, RSF_MODE_SCHED, RSF_MODE_SCHED, RSF_MODE_GC};
    env.lat_min = 20;
    env.lat_max = 20;
    env.free_gap = 1;
    env.spray_min = 1;
    env.spray_max = 2;
    env.peer_ctl_min = 12;
    env.peer_ctl_max = 40;
    env.reset_and_enable(10);
    env.run(env.quiet_len + 1500);
    if (!env.src_synced[0] || !env.syn_obs[0]) env.fail("flow 0 not synced both ways");

    // Short packets both ways keep the go, the VOQ updates, the grant and
    // request lanes, the frees and the visits on entry 0 a few cycles apart.
    sampling = 1;
    for (int b = 0; b < BURSTS; b++) begin
      if (env.pkts[0].size() < 4) env.add_packet(0, rand_range(1, 3));
      if (env.peers[0].s_pkts[0].size() < 4) env.peers[0].s_pkts[0].push_back(rand_range(1, 3));
      env.run(rand_range(1, 8));
    end
    // peer restart in the middle of the traffic, then both ways sync again
    env.peers[0].restart(env.cycle, 100);
    for (int b = 0; b < BURSTS; b++) begin
      if (env.pkts[0].size() < 4) env.add_packet(0, rand_range(1, 3));
      env.run(rand_range(1, 8));
    end
    sampling = 0;
    env.run(3000);
    if (!env.src_synced[0] || !env.syn_obs[0]) env.fail("flow 0 not synced again after the restart");

    foreach (dst_hits[k]) $display("destination op %0d: %0d forwarded, %0d from the previous request", k, dst_hits[k], dst_next_hits[k]);
    foreach (src_hits[k]) $display("source op %0d: %0d forwarded, %0d from the previous request", k, src_hits[k], src_next_hits[k]);
    if (dst_next_hits[DST_LANE] == 0) env.fail("no request lane right behind a write of its window");
    if (dst_next_hits[DST_FREE] == 0) env.fail("no free right behind a write of its window");
    if (dst_next_hits[DST_VISIT] == 0) env.fail("no visit right behind a write of its window");
    if (src_hits[SRC_GO] == 0) env.fail("no go behind a write of its VOQ");
    if (src_next_hits[SRC_ING] == 0) env.fail("no VOQ update right behind a write of its VOQ");
    if (src_hits[SRC_GRANT] == 0) env.fail("no grant lane behind a write of its VOQ");
    if (env.pkts[0].size() != 0) env.fail($sformatf("%0d packets left in VOQ 0", env.pkts[0].size()));
    if (env.peers[0].s_pkts[0].size() != 0 || env.peers[0].s_remain[0] != 0)
      env.fail("peer 0 did not finish its packets");
    env.finish();
    $finish;
  end

  initial begin
    #(10 * 20000);
    $fatal(1, "watchdog timeout");
  end

endmodule
