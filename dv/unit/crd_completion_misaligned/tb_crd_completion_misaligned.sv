// rsf_crd completion grants from a misaligned limit, protocol model counterexample
module tb_crd_completion_misaligned;
  import crd_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  crd_if bus (.clk(clk));
  crd_harness harness (.bus(bus));

  crd_env env;
  int peer_seq;
  int max_span[2];
  int start[2];
  int credit_left[2];
  int limit_before[2];
  int expected[2];
  int first_len[2];
  int head_end;

  // One request lane from peer 0, with the next control sequence
  task automatic request(int c, bit sync, int epoch, int next, int pkt_end, int backlog);
    crd_msg m = new();
    m.req_valid[c] = 1;
    m.req_sync[c] = sync;
    m.req_epoch[c] = epoch;
    m.req_next[c] = next;
    m.req_end[c] = pkt_end;
    m.req_backlog[c] = backlog;
    env.inject(0, peer_seq, m.pack());
    peer_seq = seq_add(peer_seq, 1);
    env.run(1);
  endtask

  // Limit after a completion grant: past pkt_end in whole grant units
  function automatic int completion_limit(int limit, int pkt_end);
    int units = (seq_dist(limit, pkt_end) + RSF_GRANT_UNIT - 1) / RSF_GRANT_UNIT;
    return seq_add(limit, units * RSF_GRANT_UNIT);
  endfunction

  task automatic settle(int cycles);
    repeat (cycles) begin
      env.run(1);
      for (int w = 0; w < 2; w++)
        if (env.syn_obs[w] && seq_dist(env.freed[w], env.vif_limit(w)) > max_span[w])
          max_span[w] = seq_dist(env.freed[w], env.vif_limit(w));
    end
  endtask

  initial begin
    env = new(bus, "crd_completion_misaligned");
    env.ep_id = 1;
    env.ep_count = 2;
    env.peer_en = 16'h0003;
    env.rob_auto = 0;
    env.peers[0].auto_ctl = 0;
    env.reset_and_enable(10);
    env.run(env.quiet_len + 200);
    peer_seq = 30;

    // Window 0 is left with one cell of credit and window 1 with three, the
    // worst case, whose completion grant takes limit - freed to 32 + 4 - 1.
    start[0] = 4093;
    start[1] = 4090;
    credit_left[0] = 1;
    credit_left[1] = 3;
    for (int w = 0; w < 2; w++) begin
      first_len[w] = RSF_GRANT_UNIT - credit_left[w];
      max_span[w] = 0;
      request(w, 1, 7 - w, start[w], seq_add(start[w], first_len[w]), first_len[w]);
    end
    settle(400);

    // first packet sent and freed
    for (int w = 0; w < 2; w++) begin
      limit_before[w] = completion_limit(start[w], seq_add(start[w], first_len[w]));
      if (env.vif_limit(w) != limit_before[w])
        env.fail($sformatf("window %0d limit %0d after the first packet, expected %0d", w,
                           env.vif_limit(w), limit_before[w]));
      env.freed[w] = seq_add(start[w], first_len[w]);
    end
    settle(100);

    // head packet of the longest length
    for (int w = 0; w < 2; w++) begin
      head_end = seq_add(env.freed[w], RSF_MAX_PKT_CELLS);
      expected[w] = completion_limit(limit_before[w], head_end);
      request(w, 0, 7 - w, env.freed[w], head_end, RSF_MAX_PKT_CELLS);
    end
    settle(2 * env.refresh);

    for (int w = 0; w < 2; w++) begin
      if (env.vif_limit(w) != expected[w])
        env.fail($sformatf("window %0d limit %0d, completion grant should reach %0d", w,
                           env.vif_limit(w), expected[w]));
      if (max_span[w] > RSF_WINDOW)
        env.fail($sformatf("window %0d limit - freed reached %0d", w, max_span[w]));
      if (max_span[w] != RSF_MAX_PKT_CELLS + credit_left[w])
        env.fail($sformatf("window %0d largest span %0d, expected %0d", w, max_span[w],
                           RSF_MAX_PKT_CELLS + credit_left[w]));
    end

    env.finish();
    $finish;
  end

  initial begin
    #(10 * 30000);
    $fatal(1, "watchdog timeout");
  end

endmodule
