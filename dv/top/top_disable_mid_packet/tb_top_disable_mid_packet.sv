// Software clears CTRL.ENABLE while a packet to a peer is half sent and sets it again later

module tb_top_disable_mid_packet;
  import rsf_tb_pkg::*;

  localparam int SOURCE = 0;
  localparam int PEER = 1;
  localparam int MIN_LEN = 512;
  localparam int MAX_LEN = 2048;
  localparam int PORT_DEPTH = 8;
  localparam int RESUME_TRAFFIC_CYCLES = 30_000;
  localparam bit [31:0] CTRL_DISABLED = 32'h2;
  localparam bit [31:0] CTRL_ENABLED = 32'h3;

  // The cell buffer holds at most 2,048 cells ahead of the packet on the port, and the four
  // planes carry one cell per 18 cycles each. We allow twice that drain time for control cells
  // and the credit loop, and two refresh periods for the syncs after the quiet period.
  localparam int PORT_BOUND = 2 * RSF_CBUF_CELLS * RSF_SLOT_CYCLES / TB_NUM_PLANES + 2 * RSF_DEF_REFRESH;

  bit feeding;
  bit watching;
  longint resume_cycle = -1;
  longint enable_cycle = -1;
  bit port_stuck;
  rsf_packet to_peer[$];

  task automatic feed();
    while (feeding) begin
      while (tb_top.h.drv[SOURCE].queue.size() < PORT_DEPTH) begin
        int dst = $urandom_range(2) != 0 ? PEER : 2 + $urandom_range(1);
        rsf_packet p = tb_top.h.drv[SOURCE].send(dst, $urandom_range(RSF_NUM_CLASSES - 1),
                                                 $urandom_range(MAX_LEN, MIN_LEN));
        if (dst == PEER) to_peer.push_back(p);
      end
      for (int e = 2; e < TB_NUM_EP; e++)
      if (tb_top.h.drv[e].queue.size() < 2) tb_top.h.queue_random(e, 2, RSF_MIN_PKT_BYTES, 1500, 16'hC, 4'hF);
      tb_top.h.wait_cycles(16);
    end
  endtask

  // Time each packet spends at the head of the port once the endpoint is up again
  task automatic watch_port();
    rsf_packet head = null;
    longint since = 0;
    while (watching) begin
      rsf_packet now_head = tb_top.h.drv[SOURCE].current;
      tb_top.h.wait_cycles(1);
      if (now_head != head) begin
        head  = now_head;
        since = tb_top.h.cycle;
      end
      if (head == null || resume_cycle < 0 || port_stuck) continue;
      if (tb_top.h.cycle - (since > resume_cycle ? since : resume_cycle) > PORT_BOUND) begin
        port_stuck = 1;
        tb_top.h.sb.error($sformatf(
            "ep%0d: packet %0d to ep%0d c%0d waited on s_axis for more than %0d cycles after the quiet period ended at cycle %0d (%0d more queued behind it)",
            SOURCE, head.pkt_no, head.dst, head.cls, PORT_BOUND, resume_cycle,
            tb_top.h.drv[SOURCE].queue.size()));
      end
    end
  endtask

  // Packets the source had taken or was taking at the clear may be lost, as at a reset
  function automatic void allow_loss();
    for (int peer = 0; peer < TB_NUM_EP; peer++)
    for (int c = 0; c < RSF_NUM_CLASSES; c++)
    foreach (tb_top.h.model.pending[rsf_flow(SOURCE, peer, c)][i]) begin
      rsf_packet p = tb_top.h.model.pending[rsf_flow(SOURCE, peer, c)][i];
      p.may_lose = 1;
      p.loss_reason = "taken before CTRL.ENABLE was cleared";
    end
    if (tb_top.h.drv[SOURCE].current != null) begin
      tb_top.h.drv[SOURCE].current.may_lose = 1;
      tb_top.h.drv[SOURCE].current.loss_reason = "on the port when CTRL.ENABLE was cleared";
    end
    for (int e = 0; e < TB_NUM_EP; e++) begin
      tb_top.h.model.free_mask[e][RSF_DROP_ING_FLUSH] = 1;
      for (int r = RSF_DROP_CTL_STALE; r < RSF_NUM_DROPS; r++) tb_top.h.model.free_mask[e][r] = 1;
    end
  endfunction

  // The restart renumbers the flows of the source, as a reset does
  function automatic void forget_source();
    for (int peer = 0; peer < TB_NUM_EP; peer++) begin
      tb_top.h.model.ctl_seq_valid[SOURCE][peer] = 0;
      for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
        tb_top.h.model.forget_flow(rsf_flow(SOURCE, peer, c));
        tb_top.h.model.forget_flow(rsf_flow(peer, SOURCE, c));
      end
    end
  endfunction

  function automatic bit packet_to_peer_on_wire();
    for (int p = 0; p < TB_NUM_PLANES; p++)
    if (tb_top.h.plane[p].mid_packet_on_wire(SOURCE) &&
        tb_top.h.plane[p].in_hdr[SOURCE][RSF_HDR_DST_HI:RSF_HDR_DST_LO] == PEER)
      return 1;
    return 0;
  endfunction

  initial if (tb_top.h.selected("top_disable_mid_packet")) begin
    longint clear_cycle;
    longint start;
    bit [31:0] status;
    int resumed[RSF_NUM_CLASSES];
    int pause;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 400_000;
    tb_top.h.bring_up();

    feeding  = 1;
    watching = 1;
    fork
      feed();
      watch_port();
    join_none
    tb_top.h.wait_cycles($urandom_range(5_000, 2_000));

    // Clear while a cell of a packet to the peer that is not its last is on a wire
    start = tb_top.h.cycle;
    while (!packet_to_peer_on_wire() && tb_top.h.cycle - start < 20_000) tb_top.h.wait_cycles(1);
    if (!packet_to_peer_on_wire()) tb_top.h.sb.error("no packet to the peer was ever half sent");
    allow_loss();
    clear_cycle = tb_top.h.cycle;
    tb_top.h.write_reg(SOURCE, RSF_REG_CTRL, CTRL_DISABLED);
    allow_loss();
    $display("ep%0d: CTRL.ENABLE cleared at cycle %0d with a packet to ep%0d half sent", SOURCE,
             clear_cycle, PEER);

    pause = $urandom_range(2_000, 10);
    tb_top.h.wait_cycles(pause);
    enable_cycle = tb_top.h.cycle;
    tb_top.h.write_reg(SOURCE, RSF_REG_CTRL, CTRL_ENABLED);
    $display("ep%0d: CTRL.ENABLE set again at cycle %0d, %0d cycles after the clear", SOURCE,
             enable_cycle, enable_cycle - clear_cycle);

    do begin
      tb_top.h.wait_cycles(32);
      tb_top.h.read_reg(SOURCE, RSF_REG_STATUS, status);
    end while (status[RSF_STATUS_QUIET] && tb_top.h.cycle - enable_cycle < 20_000);
    if (status[RSF_STATUS_QUIET])
      tb_top.h.sb.error($sformatf("ep%0d: still quiet 20,000 cycles after the enable", SOURCE));
    forget_source();
    resume_cycle = tb_top.h.cycle;
    $display("ep%0d: quiet period over at cycle %0d", SOURCE, resume_cycle);

    tb_top.h.wait_cycles(RESUME_TRAFFIC_CYCLES);
    feeding = 0;
    tb_top.h.wait_quiescent(100_000, 2 * tb_top.h.cfg.refresh + 512);
    watching = 0;

    // Every class toward the peer carries packets taken after the enable
    for (int c = 0; c < RSF_NUM_CLASSES; c++) resumed[c] = 0;
    foreach (to_peer[i])
    if (to_peer[i].accept_time > enable_cycle && to_peer[i].deliver_time != 0)
      resumed[to_peer[i].cls]++;
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      $display("ep%0d to ep%0d c%0d: %0d packets taken after the enable were delivered", SOURCE,
               PEER, c, resumed[c]);
      if (resumed[c] == 0)
        tb_top.h.sb.error($sformatf(
            "ep%0d to ep%0d c%0d: no packet taken after the enable was delivered", SOURCE, PEER, c));
    end
    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_disable_mid_packet");
  end
endmodule
