// Goes and flushes that meet when a peer's loss starts under a stream of short packets

module tb_top_loss_go_flush;
  import rsf_tb_pkg::*;

  `include "top_stand_ins.svh"

  localparam int LOST = 1;
  localparam int ROUNDS = 96;
  localparam int PORT_DEPTH = 4;
  localparam int MIN_CELLS = 1;
  localparam int MAX_CELLS = 3;
  localparam int SOURCE_REFRESH = 344;
  localparam int POLL = 16;

  // The real peers keep REFRESH at 320 or more, so that none of them counts us lost while our
  // control cells wait behind data. The stand-ins give the faster control traffic.
  localparam int PEER_REFRESH_MIN = 320;
  localparam int PEER_REFRESH_MAX = 400;

  // The lost peer refreshes more often than the others. Much below 240 it counts us lost while
  // our cells to it wait in the planes.
  localparam int LOST_REFRESH_MIN = 240;
  localparam int LOST_REFRESH_MAX = 300;

  localparam int STAND_IN_GAP_MIN = 100;
  localparam int STAND_IN_GAP_MAX = 300;

  localparam int SPEAK_MIN = 200;
  localparam int SPEAK_MAX = 800;
  localparam int ROUND_GAP = 2500;

  bit feeding;
  bit watching;
  int rounds = ROUNDS;
  int peer_refresh_min = PEER_REFRESH_MIN;
  int peer_refresh_max = PEER_REFRESH_MAX;
  int lost_refresh_min = LOST_REFRESH_MIN;
  int lost_refresh_max = LOST_REFRESH_MAX;
  int peer_load = 1;

  rsf_packet to_lost[$];

  // Credit cells toward the lost peer, per flow
  int open_pkt[TB_NUM_FLOWS];
  int next_cell[TB_NUM_FLOWS];
  int last_pkt[TB_NUM_FLOWS];
  longint open_start[TB_NUM_FLOWS];
  int next_seq[TB_NUM_FLOWS];
  bit seq_known[TB_NUM_FLOWS];
  bit started[longint];
  longint cells_checked;
  int framing_errors;

  // Last control cell from the lost peer to leave a plane toward us
  longint heard_count;
  longint heard_at;

  function automatic longint packet_key(int flow, int pkt_no);
    return (longint'(flow) << 32) | longint'(unsigned'(pkt_no));
  endfunction

  // One to three cells, each count equally likely
  function automatic int packet_bytes();
    int cells = $urandom_range(MAX_CELLS, MIN_CELLS);
    if (cells == 1) return RSF_MIN_PKT_BYTES;
    return $urandom_range(cells * RSF_CELL_BYTES, (cells - 1) * RSF_CELL_BYTES + 1);
  endfunction

  task automatic feed();
    while (feeding) begin
      while (tb_top.h.drv[SOURCE].queue.size() < PORT_DEPTH) begin
        int dst = $urandom_range(2) != 0 ? LOST : 2 + $urandom_range(1);
        rsf_packet p = tb_top.h.drv[SOURCE].send(dst, $urandom_range(RSF_NUM_CLASSES - 1),
                                                 packet_bytes());
        if (dst == LOST) begin
          p.may_lose = 1;
          p.loss_reason = "queued or taken while its destination was lost";
          to_lost.push_back(p);
        end
      end

      // The lost peer sends only to ep2 and ep3, because we drop its cells once we count it lost
      for (int e = 1; e < TB_NUM_EP; e++)
      if (peer_load != 0 && tb_top.h.drv[e].queue.size() < 2)
        tb_top.h.queue_random(e, 2, RSF_MIN_PKT_BYTES, 192, e == LOST ? 16'hC : 16'hD, 4'hF);
      tb_top.h.wait_cycles(4);
    end
  endtask

  function automatic void frame_error(string msg);
    framing_errors++;
    tb_top.h.sb.error(msg);
  endfunction

  // A packet's cells leave from its SOP cell through its EOP cell in consecutive sequence numbers,
  // and a new packet of the flow starts only after the EOP of the one before
  function automatic void check_credit_cell(rsf_cell item, longint start);
    rsf_hdr_t h = rsf_decode_hdr(item.hdr);
    int src, dst, cls, pkt_no, len, cell_no;
    int flow = rsf_flow(h.src, h.dst, h.cls);
    bit has_tag = rsf_parse_tag(item.payload, src, dst, cls, pkt_no, len, cell_no);

    cells_checked++;
    if (seq_known[flow] && h.seq != next_seq[flow])
      frame_error($sformatf("ep%0d to ep%0d c%0d: seq %0d at cycle %0d, expected seq %0d", h.src,
                            h.dst, h.cls, h.seq, start, next_seq[flow]));
    next_seq[flow]  = (h.seq + 1) % TB_SEQ_MOD;
    seq_known[flow] = 1;

    // An EOP cell of fewer than 12 bytes holds only part of its signature
    if (!has_tag) begin
      pkt_no  = open_pkt[flow];
      cell_no = next_cell[flow];
    end

    if (open_pkt[flow] < 0 && (!h.sop || cell_no != 0 || !has_tag)) begin
      frame_error($sformatf(
          "ep%0d to ep%0d c%0d: seq %0d at cycle %0d (SOP %0d EOP %0d) left outside any packet, tag says cell %0d of packet %0d",
          h.src, h.dst, h.cls, h.seq, start, h.sop, h.eop, has_tag ? cell_no : -1,
          has_tag ? pkt_no : -1));
      open_pkt[flow] = -1;
      return;
    end
    if (open_pkt[flow] >= 0 && (h.sop || pkt_no != open_pkt[flow] || cell_no != next_cell[flow]))
      frame_error($sformatf(
          "ep%0d to ep%0d c%0d: seq %0d at cycle %0d is cell %0d of packet %0d, expected cell %0d of packet %0d",
          h.src, h.dst, h.cls, h.seq, start, cell_no, pkt_no, next_cell[flow], open_pkt[flow]));
    if (h.sop) begin
      if (pkt_no <= last_pkt[flow])
        frame_error($sformatf(
            "ep%0d to ep%0d c%0d: packet %0d started at cycle %0d after packet %0d", h.src, h.dst,
            h.cls, pkt_no, start, last_pkt[flow]));
      last_pkt[flow] = pkt_no;
      open_start[flow] = start;
      started[packet_key(flow, pkt_no)] = 1;
    end
    open_pkt[flow]  = h.eop ? -1 : pkt_no;
    next_cell[flow] = cell_no + 1;
  endfunction

  task automatic watch_sent();
    rsf_cell cells[$];
    longint starts[$];
    foreach (open_pkt[f]) begin
      open_pkt[f] = -1;
      last_pkt[f] = -1;
    end
    while (watching) begin
      longint heard = 0;
      tb_top.h.wait_cycles(1);
      for (int p = 0; p < TB_NUM_PLANES; p++) heard += tb_top.h.plane[p].ctrl_out[SOURCE][LOST];
      if (heard != heard_count) begin
        heard_count = heard;
        heard_at = tb_top.h.cycle;
      end
      tb_top.h.take_sent(SOURCE, cells, starts);
      foreach (cells[i]) begin
        rsf_hdr_t h = rsf_decode_hdr(cells[i].hdr);
        if (h.kind == RSF_KIND_CTRL && h.dst >= FIRST_STAND_IN) follow_lanes(h.dst, cells[i].payload);
        if (h.kind == RSF_KIND_CREDIT && h.dst == LOST) check_credit_cell(cells[i], starts[i]);
      end
    end
  endtask

  task automatic lose_peer(int round);
    int flush_start;
    int value;
    int speak_delay;
    longint silent;
    longint declared;

    read_flush(flush_start);
    tb_top.h.hold_ctrl(LOST, SOURCE);
    silent = tb_top.h.cycle;

    // Silence until the flush starts
    do begin
      tb_top.h.wait_cycles(POLL);
      read_flush(value);
    end while (value == flush_start && tb_top.h.cycle - silent < 20 * SOURCE_REFRESH);
    declared = tb_top.h.cycle;
    if (value == flush_start)
      tb_top.h.sb.error($sformatf("round %0d: ING_FLUSH did not move in %0d cycles of silence", round,
                                  declared - silent));

    speak_delay = $urandom_range(SPEAK_MAX, SPEAK_MIN);
    tb_top.h.wait_cycles(speak_delay);
    tb_top.h.release_ctrl(LOST, SOURCE);
    read_flush(value);
    $display("round %0d: ep%0d silent from cycle %0d, last heard at %0d, flush seen by %0d (%0d after), speaks at %0d, ING_FLUSH +%0d, %0d cells to it checked",
             round, LOST, silent, heard_at, declared, declared - heard_at, declared + speak_delay, value - flush_start, cells_checked);
  endtask

  initial if (tb_top.h.selected("top_loss_go_flush")) begin
    longint boundary;
    int flush_base;
    int flush_end;
    int missing_cells;
    int missing_packets;
    int delivered_packets;
    int counts[RSF_NUM_DROPS];
    int group;

    if ($test$plusargs("sva_off")) begin
      $assertoff;
      $display("assertions switched off");
    end
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("peer_refresh_min=%d", peer_refresh_min));
    void'($value$plusargs("peer_refresh_max=%d", peer_refresh_max));
    void'($value$plusargs("lost_refresh_min=%d", lost_refresh_min));
    void'($value$plusargs("lost_refresh_max=%d", lost_refresh_max));
    void'($value$plusargs("peer_load=%d", peer_load));
    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 200_000 + 12_000 * rounds;
    tb_top.h.cfg.refresh = SOURCE_REFRESH;
    tb_top.h.bring_up();
    tb_top.h.write_reg(SOURCE, RSF_REG_REFRESH, SOURCE_REFRESH);
    for (int e = 1; e < TB_NUM_EP; e++)
    tb_top.h.write_reg(e, RSF_REG_REFRESH, e == LOST ?
                       $urandom_range(lost_refresh_max, lost_refresh_min) :
                       $urandom_range(peer_refresh_max, peer_refresh_min));

    // Sixteen endpoints at this one, twelve of them stand-ins
    tb_top.h.write_reg(SOURCE, RSF_REG_PEER_EN, 32'hFFFF);
    tb_top.h.commit_all(16'h1 << SOURCE, RSF_REG_EP_COUNT, EP_COUNT, RSF_REG_ACT_EP_COUNT, boundary);
    $display("REFRESH %0d at ep%0d, %0d to %0d at ep%0d, %0d to %0d at the other peers, stand-ins every %0d to %0d cycles, %0d rounds, peer traffic %0d",
             SOURCE_REFRESH, SOURCE, lost_refresh_min, lost_refresh_max, LOST, peer_refresh_min, peer_refresh_max,
             STAND_IN_GAP_MIN, STAND_IN_GAP_MAX, rounds, peer_load);

    // The lost peer's view of this endpoint sees losses that the model does not predict
    for (int r = RSF_DROP_CTL_STALE; r < RSF_NUM_DROPS; r++) tb_top.h.model.free_mask[LOST][r] = 1;
    tb_top.h.model.free_mask[SOURCE][RSF_DROP_ING_FLUSH] = 1;

    for (int p = 0; p < TB_NUM_PLANES; p++) tb_top.h.plane[p].log_in[SOURCE] = 1;
    stand_ins_on = 1;
    watching = 1;
    fork
      run_basic_stand_ins(STAND_IN_GAP_MIN, STAND_IN_GAP_MAX);
      watch_sent();
    join_none
    tb_top.h.wait_cycles(4 * SOURCE_REFRESH);
    read_flush(flush_base);
    feeding = 1;
    fork
      feed();
    join_none
    tb_top.h.wait_cycles(ROUND_GAP);

    for (int round = 0; round < rounds; round++) begin
      lose_peer(round);
      tb_top.h.wait_cycles(ROUND_GAP);
    end

    // Packets for the peer must all arrive again once it is heard. They are queued behind every
    // earlier packet of their flow, so the run only drains once each of those is delivered or flushed.
    feeding = 0;
    while (!tb_top.h.drv[SOURCE].idle()) tb_top.h.wait_cycles(16);
    for (int c = 0; c < RSF_NUM_CLASSES; c++)
    to_lost.push_back(tb_top.h.drv[SOURCE].send(LOST, c, packet_bytes()));
    tb_top.h.wait_quiescent(100_000, 2 * SOURCE_REFRESH + SETTLE);
    watching = 0;
    read_flush(flush_end);

    // Every packet for the lost peer arrived whole or never left and was flushed
    missing_cells = 0;
    missing_packets = 0;
    delivered_packets = 0;
    foreach (to_lost[i]) begin
      automatic rsf_packet p = to_lost[i];
      automatic bit was_started = started.exists(packet_key(rsf_flow(p.src, p.dst, p.cls), p.pkt_no));
      if (p.deliver_time != 0) delivered_packets++;
      else if (was_started)
        frame_error($sformatf("packet %0d of flow %0d>%0d c%0d (%0d cells) was started and never delivered",
                              p.pkt_no, p.src, p.dst, p.cls, p.num_cells()));
      else begin
        missing_cells += p.num_cells();
        missing_packets++;
      end
    end
    foreach (open_pkt[f])
    if (open_pkt[f] >= 0)
      frame_error($sformatf("flow %0d: packet %0d started at cycle %0d is still open, cell %0d never sent",
                            f, open_pkt[f], open_start[f], next_cell[f]));
    $display("ep%0d: %0d packets for ep%0d, %0d delivered, %0d (%0d cells) never sent, ING_FLUSH grew by %0d",
             SOURCE, to_lost.size(), LOST, delivered_packets, missing_packets, missing_cells,
             flush_end - flush_base);
    if (flush_end - flush_base != missing_cells)
      tb_top.h.sb.error($sformatf(
          "ep%0d: ING_FLUSH grew by %0d, but the packets for ep%0d that never left hold %0d cells",
          SOURCE, flush_end - flush_base, LOST, missing_cells));

    // No cell is lost in a plane here, so the lost peer never drops part of a packet
    tb_top.h.read_drops(LOST, counts);
    group = counts[RSF_DROP_RSM_GAP] + counts[RSF_DROP_RSM_NO_SOP] + counts[RSF_DROP_RSM_LENGTH];
    if (group != 0)
      tb_top.h.sb.error($sformatf("ep%0d: RSM_GAP %0d, RSM_NO_SOP %0d, RSM_LENGTH %0d with no cell lost",
                                  LOST, counts[RSF_DROP_RSM_GAP], counts[RSF_DROP_RSM_NO_SOP],
                                  counts[RSF_DROP_RSM_LENGTH]));
    $display("%0d credit cells to ep%0d checked, %0d framing errors, %0d control cells from stand-ins",
             cells_checked, LOST, framing_errors, stand_in_cells);
    stand_ins_on = 0;
    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_loss_go_flush");
  end
endmodule
