// CTRL.ENABLE of one endpoint clears while a credit packet to a peer is half sent and is set
// again. The packet in progress and a packet already charged may be lost, every later packet of
// the endpoint must arrive, and its host port must keep moving.

module tb_top_ing_disable_mid_packet;
  import rsf_tb_pkg::*;

  localparam int SRC = 0;
  localparam int PEER = 1;

  // The endpoint's flows as after a reset, with its counters kept: a packet that had started or
  // may have been charged at the disable may be lost, and stale control and reassembly drops
  // around the restart are counted but not predicted.
  function automatic void forget_src(bit mark);
    for (int peer = 0; peer < TB_NUM_EP; peer++) begin
      if (peer == SRC) continue;
      tb_top.h.model.ctl_seq_valid[SRC][peer] = 0;
      tb_top.h.model.ctl_log[SRC][peer].delete();
      for (int r = RSF_DROP_CTL_STALE; r < RSF_NUM_DROPS; r++) begin
        tb_top.h.model.free_mask[peer][r] = 1;
        tb_top.h.model.free_mask[SRC][r] = 1;
      end
      tb_top.h.model.free_mask[SRC][RSF_DROP_ING_FLUSH] = 1;
      for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
        automatic int flow = rsf_flow(SRC, peer, c);
        if (mark)
          foreach (tb_top.h.model.pending[flow][i]) begin
            rsf_packet p = tb_top.h.model.pending[flow][i];
            if (p.pkt_no <= tb_top.h.model.last_pkt[flow] + 1 && !p.must_lose) begin
              p.may_lose = 1;
              p.loss_reason = "started or charged at a disable";
            end
          end
        tb_top.h.model.forget_flow(flow);
        tb_top.h.model.forget_flow(rsf_flow(peer, SRC, c));
      end
    end
  endfunction

  initial if (tb_top.h.selected("top_ing_disable_mid_packet")) begin
    longint start;
    bit [11:0] first_seq;
    bit [5:0] voq;
    int off_cycles;
    int required;
    bit half_sent;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 400_000;
    tb_top.h.bring_up();

    // Only SRC sends: mostly to PEER in every class, so a packet to PEER is nearly always in
    // progress, and some to the others
    tb_top.h.queue_random(SRC, 60, 512, 2048, 16'h1 << PEER, 4'hF);
    tb_top.h.queue_random(SRC, 20, 512, 2048, 16'hC, 4'hF);
    tb_top.h.wait_cycles($urandom_range(2_000, 5_000));

    // A packet to PEER with at least one cell sent and two or more to go
    start = tb_top.h.cycle;
    half_sent = 0;
    do begin
      @(posedge tb_top.h.clk);
      #1;
      if (tb_top.h.g_ep[SRC].u_dut.u_spr.u_sel.u_credit.pkt_active_q &&
          tb_top.h.g_ep[SRC].u_dut.u_spr.u_sel.u_credit.pkt_voq_q[5:2] == PEER &&
          tb_top.h.g_ep[SRC].u_dut.u_spr.u_sel.u_credit.pkt_left_q >= 6) begin
        voq = tb_top.h.g_ep[SRC].u_dut.u_spr.u_sel.u_credit.pkt_voq_q;
        first_seq = tb_top.h.g_ep[SRC].u_dut.u_spr.u_sel.u_credit.pkt_seq_q;
        while (tb_top.h.g_ep[SRC].u_dut.u_spr.u_sel.u_credit.pkt_active_q &&
               tb_top.h.g_ep[SRC].u_dut.u_spr.u_sel.u_credit.pkt_voq_q == voq &&
               tb_top.h.g_ep[SRC].u_dut.u_spr.u_sel.u_credit.pkt_seq_q == first_seq) begin
          @(posedge tb_top.h.clk);
          #1;
        end
        half_sent = tb_top.h.g_ep[SRC].u_dut.u_spr.u_sel.u_credit.pkt_active_q &&
            tb_top.h.g_ep[SRC].u_dut.u_spr.u_sel.u_credit.pkt_voq_q == voq &&
            tb_top.h.g_ep[SRC].u_dut.u_spr.u_sel.u_credit.pkt_left_q >= 3;
      end
    end while (!half_sent && tb_top.h.cycle - start < 50_000);
    if (!half_sent) tb_top.h.sb.error("no packet to the peer was ever half sent");

    off_cycles = $urandom_range(10, 2_000);
    $display("ep%0d: ENABLE cleared at cycle %0d with VOQ %0d half sent, set again %0d cycles later",
             SRC, tb_top.h.cycle, voq, off_cycles);
    tb_top.h.write_reg(SRC, RSF_REG_CTRL, 1 << RSF_CTRL_FAIL_SILENT);
    forget_src(1);
    tb_top.h.wait_cycles(off_cycles);
    forget_src(0);
    tb_top.h.enable(SRC);
    forget_src(0);

    // Packets offered after the enable, to the peer in every class and to the others
    tb_top.h.queue_random(SRC, 40, 512, 2048, 16'h1 << PEER, 4'hF);
    tb_top.h.queue_random(SRC, 10, 512, 2048, 16'hC, 4'hF);
    tb_top.h.wait_cycles(RSF_DEF_QUIET + 1_000);
    forget_src(0);

    tb_top.h.wait_quiescent(200_000, 2 * tb_top.h.cfg.refresh + 512);
    required = tb_top.h.model.outstanding_required();
    if (!tb_top.h.drv[SRC].idle())
      tb_top.h.sb.error($sformatf("ep%0d: host port still holds packets", SRC));
    $display("ep%0d: %0d required packets left", SRC, required);
    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_ing_disable_mid_packet");
  end
endmodule
