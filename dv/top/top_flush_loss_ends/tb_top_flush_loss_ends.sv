// A peer's loss ends while the flush walks its multi-cell packets (four endpoints, as the testbench has)

module tb_top_flush_loss_ends;
  import rsf_tb_pkg::*;

  localparam int SOURCE = 0;
  localparam int PEER = 1;
  localparam int ROUNDS = 3;
  localparam int MIN_LEN = 1024;
  localparam int MAX_LEN = 2048;
  localparam int PORT_DEPTH = 6;
  localparam int REFRESH_MIN = 320;
  localparam int REFRESH_MAX = 400;
  localparam int END_MIN = 200;
  localparam int END_MAX = 1500;
  localparam int POLL = 16;
  localparam int AFTER_PACKETS = 20;

  // The peer's grants come slowly while the source fills its queues, so that the flush has
  // hundreds of cells to walk when the loss starts
  localparam int FILL_DRAIN_RATE = 32;
  localparam int FILL_CELLS = 600;

  bit feeding;
  bit checking;
  rsf_packet to_peer[$];
  int flush_base;
  int mid_packet_ends;
  longint loss_end;

  task automatic feed();
    while (feeding) begin
      while (tb_top.h.drv[SOURCE].queue.size() < PORT_DEPTH) begin
        int dst = $urandom_range(2) != 0 ? PEER : 2 + $urandom_range(1);
        rsf_packet p = tb_top.h.drv[SOURCE].send(dst, $urandom_range(RSF_NUM_CLASSES - 1),
                                                 $urandom_range(MAX_LEN, MIN_LEN));
        if (dst == PEER) begin
          p.may_lose = 1;
          p.loss_reason = "flushed while its destination was lost";
          to_peer.push_back(p);
        end
      end
      for (int e = 2; e < TB_NUM_EP; e++)
      if (tb_top.h.drv[e].queue.size() < 2) tb_top.h.queue_random(e, 2, MIN_LEN, MAX_LEN, 16'hD, 4'hF);
      tb_top.h.wait_cycles(16);
    end
  endtask

  // Every flow of the source sends each packet from its SOP cell through its EOP cell, and a new
  // packet starts only after the EOP of the one before
  task automatic check_cells();
    int open_pkt[TB_NUM_FLOWS];
    int next_cell[TB_NUM_FLOWS];
    rsf_cell cells[$];
    longint starts[$];
    foreach (open_pkt[f]) open_pkt[f] = -1;
    while (checking) begin
      tb_top.h.wait_cycles(1);
      tb_top.h.take_sent(SOURCE, cells, starts);
      foreach (cells[i]) begin
        rsf_hdr_t h = rsf_decode_hdr(cells[i].hdr);
        int src, dst, cls, pkt_no, len, cell_no;
        int flow;
        bit has_tag;
        if (h.kind != RSF_KIND_CREDIT) continue;
        flow = rsf_flow(h.src, h.dst, h.cls);
        has_tag = rsf_parse_tag(cells[i].payload, src, dst, cls, pkt_no, len, cell_no);
        if (!has_tag) begin
          pkt_no  = open_pkt[flow];
          cell_no = next_cell[flow];
        end
        if (open_pkt[flow] < 0 && (!h.sop || cell_no != 0))
          tb_top.h.sb.error($sformatf(
              "ep%0d to ep%0d c%0d: seq %0d at cycle %0d is cell %0d of packet %0d, sent with no SOP before it",
              h.src, h.dst, h.cls, h.seq, starts[i], cell_no, pkt_no));
        else if (open_pkt[flow] >= 0 && (h.sop || pkt_no != open_pkt[flow] || cell_no != next_cell[flow]))
          tb_top.h.sb.error($sformatf(
              "ep%0d to ep%0d c%0d: seq %0d at cycle %0d is cell %0d of packet %0d, expected cell %0d of packet %0d",
              h.src, h.dst, h.cls, h.seq, starts[i], cell_no, pkt_no, next_cell[flow], open_pkt[flow]));
        open_pkt[flow]  = h.eop ? -1 : pkt_no;
        next_cell[flow] = cell_no + 1;
      end
    end
  endtask

  task automatic read_flush(output int value);
    bit [31:0] raw;
    tb_top.h.read_reg(SOURCE, RSF_REG_DROP_BASE + 16'(4 * RSF_DROP_ING_FLUSH), raw);
    value = raw;
  endtask

  // Cells of packets to the peer that the source has taken since the last loss and not started
  function automatic int queued_for_peer();
    int total = 0;
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      int flow = rsf_flow(SOURCE, PEER, c);
      foreach (tb_top.h.model.pending[flow][i])
      if (tb_top.h.model.pending[flow][i].pkt_no > tb_top.h.model.last_pkt[flow] &&
          tb_top.h.model.pending[flow][i].accept_time > loss_end)
        total += tb_top.h.model.pending[flow][i].num_cells();
    end
    return total;
  endfunction

  // One loss: silence, declaration, and an end while the flush counter still climbs
  task automatic lose_peer(int round);
    int flush_start;
    int flushed;
    int previous;
    int queued;
    int delay;
    longint start;
    longint declared;

    start = tb_top.h.cycle;
    while (queued_for_peer() < FILL_CELLS && tb_top.h.cycle - start < 40_000) tb_top.h.wait_cycles(64);
    queued = queued_for_peer();
    read_flush(flush_start);
    tb_top.h.hold_ctrl(PEER, SOURCE);
    $display("round %0d: ep%0d silent toward ep%0d from cycle %0d, %0d cells queued for it", round,
             PEER, SOURCE, tb_top.h.cycle, queued);

    start = tb_top.h.cycle;
    do begin
      tb_top.h.wait_cycles(POLL);
      read_flush(flushed);
    end while (flushed == flush_start && tb_top.h.cycle - start < 8 * REFRESH_MAX);
    if (flushed == flush_start) begin
      tb_top.h.sb.error($sformatf("round %0d: ING_FLUSH did not move in %0d cycles of silence", round,
                                  8 * REFRESH_MAX));
      tb_top.h.release_ctrl(PEER, SOURCE);
      return;
    end
    declared = tb_top.h.cycle;

    // Past the delay, the loss ends at the first poll that sees the walk still flushing
    delay = $urandom_range(END_MAX / 2, END_MIN);
    do begin
      tb_top.h.wait_cycles(POLL);
      previous = flushed;
      read_flush(flushed);
    end while ((tb_top.h.cycle - declared < delay || flushed == previous) &&
               tb_top.h.cycle - declared < END_MAX);
    tb_top.h.release_ctrl(PEER, SOURCE);
    loss_end = tb_top.h.cycle;
    $display("round %0d: loss declared by cycle %0d, ended at cycle %0d with %0d of %0d queued cells flushed%s",
             round, declared, tb_top.h.cycle, flushed - flush_start, queued,
             flushed != previous ? ", flush still running" : "");
    if (flushed != previous && flushed - flush_start < queued) mid_packet_ends++;
  endtask

  initial if (tb_top.h.selected("top_flush_loss_ends")) begin
    int flushed;
    int missing;
    int lost_packets;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 600_000;
    tb_top.h.cfg.refresh = $urandom_range(REFRESH_MAX, REFRESH_MIN);
    tb_top.h.bring_up();
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.write_reg(e, RSF_REG_REFRESH, tb_top.h.cfg.refresh);
    tb_top.h.write_reg(PEER, RSF_REG_DRAIN_RATE, FILL_DRAIN_RATE);
    $display("REFRESH %0d on every endpoint, DRAIN_RATE %0d at ep%0d", tb_top.h.cfg.refresh,
             FILL_DRAIN_RATE, PEER);

    // The peer's restart state and this endpoint's windows see losses that the model does not
    // predict, so those counters are only printed
    for (int r = RSF_DROP_CTL_STALE; r < RSF_NUM_DROPS; r++) begin
      tb_top.h.model.free_mask[SOURCE][r] = 1;
      tb_top.h.model.free_mask[PEER][r] = 1;
    end
    tb_top.h.model.free_mask[SOURCE][RSF_DROP_ING_FLUSH] = 1;
    read_flush(flush_base);

    for (int p = 0; p < TB_NUM_PLANES; p++) tb_top.h.plane[p].log_in[SOURCE] = 1;
    feeding  = 1;
    checking = 1;
    fork
      feed();
      check_cells();
    join_none

    for (int round = 0; round < ROUNDS; round++) begin
      lose_peer(round);
      tb_top.h.wait_cycles(4 * tb_top.h.cfg.refresh);
    end
    if (mid_packet_ends == 0)
      tb_top.h.sb.error("no loss ended while the flush was still walking queued packets");

    // Packets taken once the last loss is over must all arrive
    feeding = 0;
    tb_top.h.write_reg(PEER, RSF_REG_DRAIN_RATE, RSF_DEF_DRAIN_RATE);
    for (int n = 0; n < AFTER_PACKETS; n++)
    void'(tb_top.h.drv[SOURCE].send(PEER, n % RSF_NUM_CLASSES, $urandom_range(MAX_LEN, MIN_LEN)));
    tb_top.h.wait_quiescent(200_000, 2 * tb_top.h.cfg.refresh + 512);
    checking = 0;

    // Every packet for the peer arrived whole or was flushed whole and counted
    missing = 0;
    lost_packets = 0;
    foreach (to_peer[i])
    if (to_peer[i].deliver_time == 0) begin
      missing += to_peer[i].num_cells();
      lost_packets++;
    end
    read_flush(flushed);
    $display("ep%0d: %0d packets (%0d cells) for ep%0d never delivered, ING_FLUSH grew by %0d", SOURCE,
             lost_packets, missing, PEER, flushed - flush_base);
    if (flushed - flush_base != missing)
      tb_top.h.sb.error($sformatf(
          "ep%0d: ING_FLUSH grew by %0d, but the packets for ep%0d that never arrived hold %0d cells",
          SOURCE, flushed - flush_base, PEER, missing));
    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_flush_loss_ends");
  end
endmodule
