// rsf_crd with fifteen peers, a packet on every flow in turn each way
module tb_crd_all_windows;
  import crd_tb_pkg::*;

  localparam int PEERS = 15;
  localparam int FLOWS = PEERS * RSF_NUM_CLASSES;
  // destination request {valid, op, peer, class, payload}, the payload being four request lanes
  localparam int DST_PAYLOAD_W = RSF_NUM_CLASSES * (2 + RSF_EPOCH_W + 3 * RSF_SEQ_W);
  localparam int DST_ARG_W = RSF_CLASS_W + DST_PAYLOAD_W;
  localparam int DST_LANE = 1;
  // source request {valid, op, peer, class, payload}, the payload being four grant lanes
  localparam int SRC_PAYLOAD_W = RSF_NUM_CLASSES * (2 + RSF_EPOCH_W + RSF_SEQ_W);
  localparam int SRC_ARG_W = RSF_CLASS_W + SRC_PAYLOAD_W;
  localparam int SRC_GRANT = 3;
  localparam int DST_VALID = DST_ARG_W + RSF_EP_W + 3;
  localparam int SRC_VALID = SRC_ARG_W + RSF_EP_W + 3;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  crd_if bus (.clk(clk));
  crd_harness harness (.bus(bus));

  crd_env env;
  bit upd_seen[RSF_NUM_WIN];
  bit dst_seen[RSF_NUM_WIN];
  bit src_seen[RSF_NUM_VOQ];
  int sent_before[RSF_NUM_EP];
  int freed_before;
  int total_cells;

  // every table entry that reaches the compute stage, and every window update
  always @(negedge clk) begin
    // A control cell and a grant pass work on all four flows of their peer.
    if (harness.dut.u_dst.s2_q[DST_VALID]) begin
      if (int'(harness.dut.u_dst.s2_q[DST_VALID-1-:3]) == DST_LANE)
        for (int c = 0; c < RSF_NUM_CLASSES; c++)
          dst_seen[int'(harness.dut.u_dst.s2_q[DST_ARG_W+:RSF_EP_W])*RSF_NUM_CLASSES+c] = 1;
      else dst_seen[int'(harness.dut.u_dst.s2_q[DST_PAYLOAD_W+:RSF_WIN_W])] = 1;
    end
    if (harness.dut.u_src.s2_q[SRC_VALID]) begin
      if (int'(harness.dut.u_src.s2_q[SRC_VALID-1-:3]) == SRC_GRANT)
        for (int c = 0; c < RSF_NUM_CLASSES; c++)
          src_seen[int'(harness.dut.u_src.s2_q[SRC_ARG_W+:RSF_EP_W])*RSF_NUM_CLASSES+c] = 1;
      else src_seen[int'(harness.dut.u_src.s2_q[SRC_PAYLOAD_W+:RSF_VOQ_W])] = 1;
    end
    if (bus.crd_win_upd_valid) upd_seen[int'(bus.crd_win_upd_win)] = 1;
  end

  initial begin
    env = new(bus, "crd_all_windows");
    env.ep_id = 15;
    env.ep_count = 16;
    env.peer_en = 16'hFFFF;
    env.class_mode = {RSF_MODE_BE, RSF_MODE_BE, RSF_MODE_GC, RSF_MODE_GC};
    env.sched_part = 128;
    // pacing opened wide, so that every window is judged on credit alone
    env.drain_rate = 4096;
    env.reset_and_enable(10);
    env.run(env.quiet_len + 3000);
    for (int f = 0; f < FLOWS; f++) begin
      if (!env.syn_obs[f]) env.fail($sformatf("window %0d not synced", f));
      if (!env.src_synced[f]) env.fail($sformatf("VOQ %0d not synced", f));
    end

    // one packet per VOQ and one per peer flow, in index order
    for (int p = 0; p < RSF_NUM_EP; p++) sent_before[p] = env.peers[p].cells_sent;
    freed_before = env.cells_freed;
    total_cells = 0;
    for (int f = 0; f < FLOWS; f++) begin
      automatic int len = 1 + f % 8;
      env.add_packet(f, len);
      env.peers[f/RSF_NUM_CLASSES].s_pkts[f%RSF_NUM_CLASSES].push_back(len);
      total_cells += len;
      env.run(3);
    end
    env.run(4 * env.refresh);

    for (int f = 0; f < FLOWS; f++) begin
      if (env.pkts[f].size() != 0) env.fail($sformatf("VOQ %0d did not send its packet", f));
      if (!upd_seen[f]) env.fail($sformatf("no window update for window %0d", f));
    end
    for (int p = 0; p < PEERS; p++)
      for (int c = 0; c < RSF_NUM_CLASSES; c++)
        if (env.peers[p].s_pkts[c].size() != 0 || env.peers[p].s_remain[c] != 0)
          env.fail($sformatf("flow of peer %0d class %0d did not send its packet", p, c));
    if (env.cells_freed - freed_before != total_cells)
      env.fail($sformatf("%0d cells freed, %0d sent by the peers", env.cells_freed - freed_before, total_cells));
    for (int w = 0; w < RSF_NUM_WIN; w++) begin
      if (!dst_seen[w]) env.fail($sformatf("window word %0d never reached the compute stage", w));
      if (!src_seen[w]) env.fail($sformatf("flow word %0d never reached the compute stage", w));
    end
    env.finish();
    $finish;
  end

  initial begin
    #(10 * 30000);
    $fatal(1, "watchdog timeout");
  end

endmodule
