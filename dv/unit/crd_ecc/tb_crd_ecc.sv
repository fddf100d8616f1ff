// rsf_crd table words with one and two flipped bits
module tb_crd_ecc;
  import crd_tb_pkg::*;

  // request stage layout of the two pipelines: {valid, op, peer, argument}
  // An entry is the word of a peer with its four flows or windows, and the
  // class heads the argument.
  localparam int DST_ARG_W = RSF_CLASS_W + RSF_NUM_CLASSES * (2 + RSF_EPOCH_W + 3 * RSF_SEQ_W);
  localparam int SRC_ARG_W = RSF_CLASS_W + RSF_NUM_CLASSES * (2 + RSF_EPOCH_W + RSF_SEQ_W);
  localparam int DST_VALID = DST_ARG_W + RSF_EP_W + 3;
  localparam int SRC_VALID = SRC_ARG_W + RSF_EP_W + 3;
  localparam int DST_WORD_W = 4 * 89;
  localparam int SRC_WORD_W = 4 * 55;
  localparam int LIMIT = 600;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  crd_if bus (.clk(clk));
  crd_harness harness (.bus(bus));

  crd_env env;

  // The word leaves the RAM in the cycle after its read, when the request is
  // in stage 1.
  function automatic bit dst_out(int w);
    return harness.dut.u_dst.s1_q[DST_VALID] &&
           int'(harness.dut.u_dst.s1_q[DST_ARG_W+:RSF_EP_W]) == w / RSF_NUM_CLASSES;
  endfunction

  function automatic bit src_out(int v);
    return harness.dut.u_src.s1_q[SRC_VALID] &&
           int'(harness.dut.u_src.s1_q[SRC_ARG_W+:RSF_EP_W]) == v / RSF_NUM_CLASSES;
  endfunction

  // A word is flipped only while no request for it is in a pipeline, since a
  // write already on its way would cover the flip before anything reads it.
  function automatic bit dst_busy(int w);
    int p = w / RSF_NUM_CLASSES;
    return (harness.dut.u_dst.s0_q[DST_VALID] && int'(harness.dut.u_dst.s0_q[DST_ARG_W+:RSF_EP_W]) == p) ||
           dst_out(w) ||
           (harness.dut.u_dst.s2_q[DST_VALID] && int'(harness.dut.u_dst.s2_q[DST_ARG_W+:RSF_EP_W]) == p) ||
           (harness.dut.u_dst.s3_q[DST_WORD_W+RSF_EP_W] && int'(harness.dut.u_dst.s3_q[DST_WORD_W+:RSF_EP_W]) == p);
  endfunction

  function automatic bit src_busy(int v);
    int p = v / RSF_NUM_CLASSES;
    return (harness.dut.u_src.s0_q[SRC_VALID] && int'(harness.dut.u_src.s0_q[SRC_ARG_W+:RSF_EP_W]) == p) ||
           src_out(v) ||
           (harness.dut.u_src.s2_q[SRC_VALID] && int'(harness.dut.u_src.s2_q[SRC_ARG_W+:RSF_EP_W]) == p) ||
           (harness.dut.u_src.s3_q[SRC_WORD_W+RSF_EP_W] && int'(harness.dut.u_src.s3_q[SRC_WORD_W+:RSF_EP_W]) == p);
  endfunction

  task automatic wait_idle(bit dst, int index);
    while (dst ? dst_busy(index) : src_busy(index)) env.run(1);
  endtask

  // Run until the word is read, then expect the flag in one of the next two cycles
  task automatic expect_flag(bit dst, int index, int chk, string what);
    int seen = -1;
    int flag = -1;
    for (int k = 0; k < LIMIT && seen < 0; k++) begin
      env.run(1);
      if (dst ? dst_out(index) : src_out(index)) seen = env.cycle;
    end
    if (seen < 0) begin
      env.fail($sformatf("%s: word never read", what));
      return;
    end
    for (int k = 0; k < 2 && flag < 0; k++) begin
      env.run(1);
      if (bus.crd_chk[chk]) flag = env.cycle;
    end
    if (flag < 0) env.fail($sformatf("%s: no checker flag within 2 cycles of the read", what));
    else $display("[%0d] %s flagged %0d cycle(s) after the word left the RAM", env.cycle, what, flag - seen);
    if (chk == RSF_CHK_ECC1 && bus.crd_chk[RSF_CHK_ECC2]) env.fail($sformatf("%s: single error flagged as double", what));
  endtask

  initial begin
    env = new(bus, "crd_ecc");
    env.ep_id = 1;
    env.ep_count = 2;
    env.peer_en = 16'h0003;
    env.class_mode = {RSF_MODE_SCHED, RSF_MODE_SCHED, RSF_MODE_BE, RSF_MODE_GC};
    env.pkt_pct = 30;
    env.max_len = 8;
    env.reset_and_enable(10);
    env.run(env.quiet_len + 2000);
    if (!env.syn_obs[0]) env.fail("window 0 never synced");

    // A single error is corrected, so the model stays in step afterwards. The
    // window word bits are picked outside limit and freed, which the bound
    // checker sums straight from the RAM.
    env.ecc_expected = 1;
    wait_idle(1, 0);
    harness.dut.u_dst.u_table.u_low.mem_q[0][30] ^= 1'b1;
    expect_flag(1, 0, RSF_CHK_ECC1, "window 0, one bit");
    wait_idle(0, 0);
    harness.dut.u_src.u_table.u_low.mem_q[0][2] ^= 1'b1;
    expect_flag(0, 0, RSF_CHK_ECC1, "VOQ 0, one bit");
    env.run(20);
    env.ecc_expected = 0;
    env.run(1500);
    if (env.pkts_sent == 0) env.fail("no packet sent");

    // Two flipped bits raise the uncorrectable flag, and the rest is left to
    // the fail-silent reaction.
    env.ecc_expected = 1;
    wait_idle(0, 3);
    // VOQ 3 is the last quarter of peer 0's word, in a RAM of its own
    harness.dut.u_src.u_table.g_high[3].u_high.mem_q[0][5] ^= 1'b1;
    harness.dut.u_src.u_table.g_high[3].u_high.mem_q[0][30] ^= 1'b1;
    expect_flag(0, 3, RSF_CHK_ECC2, "VOQ 3, two bits");
    wait_idle(1, 0);
    harness.dut.u_dst.u_table.u_low.mem_q[0][32] ^= 1'b1;
    harness.dut.u_dst.u_table.u_low.mem_q[0][40] ^= 1'b1;
    expect_flag(1, 0, RSF_CHK_ECC2, "window 0, two bits");
    if (env.ecc2_seen < 2) env.fail($sformatf("uncorrectable flag seen in %0d cycles", env.ecc2_seen));
    env.finish();
    $finish;
  end

  initial begin
    #(10 * 20000);
    $fatal(1, "watchdog timeout");
  end

endmodule
