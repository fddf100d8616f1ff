// rsf_crd requests while rsf_ing flushes the only packet of a flow: the VOQ updates of the
// flush steps show no cells queued, and a request with backlog 0 must carry pkt_end = next_seq
module tb_crd_flush_pkt_end;
  import crd_tb_pkg::*;

  localparam int VOQ = 0;
  localparam int PKT_LEN = 4;

  `include "crd_bench.svh"
  `include "unit_end.svh"

  crd_env env;
  int mark = 0;
  bit flushing = 0;
  int flush_reqs = 0;

  task automatic step();
    env.run(1);
    while (mark < env.held.size()) begin
      crd_msg m = new();
      m.unpack(env.held[mark].payload);
      if (flushing && m.req_valid[VOQ]) begin
        flush_reqs++;
        $display("request during the flush: sync %0d next_seq %0d backlog %0d pkt_end %0d",
                 m.req_sync[VOQ], m.req_next[VOQ], m.req_backlog[VOQ], m.req_end[VOQ]);
        if (m.req_backlog[VOQ] == 0 && m.req_end[VOQ] != m.req_next[VOQ])
          env.fail($sformatf("request with backlog 0: next_seq %0d, pkt_end %0d", m.req_next[VOQ],
                             m.req_end[VOQ]));
      end
      mark++;
    end
  endtask

  task automatic run_steps(int cycles);
    repeat (cycles) step();
  endtask

  initial begin
    env = new(bus, "crd_flush_pkt_end");
    env.ep_id = 1;
    env.ep_count = 2;
    env.peer_en = 16'h0003;
    env.refresh = 512;
    env.rob_auto = 0;
    env.peers[0].auto_ctl = 0;
    env.hold_peer[0] = 1;
    env.reset_and_enable(10);
    env.run(env.quiet_len + 200);
    begin
      automatic crd_msg m = new();
      env.inject(0, 40, m.pack());
    end

    // A fresh head packet of 4 cells, then the updates of its first three
    // flush steps, as rsf_ing sends them: no cells queued, no new head
    env.add_packet(VOQ, PKT_LEN);
    run_steps(50);
    flushing = 1;
    for (int k = 0; k < PKT_LEN - 1; k++) begin
      env.upd_voq.push_back(VOQ);
      env.upd_cells.push_back(0);
      env.upd_head.push_back(PKT_LEN);
      env.upd_new.push_back(0);
      run_steps(2);
    end
    run_steps(3 * env.refresh);
    flushing = 0;

    // The EOP step empties the queue
    void'(env.pkts[VOQ].pop_front());
    env.send_update(VOQ, 0);
    run_steps(200);
    if (flush_reqs == 0) env.fail("no request for the flow during the flush");
    env.finish();
    $finish;
  end

  initial watchdog(40000);

endmodule
