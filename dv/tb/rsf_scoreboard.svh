// Checks deliveries, link traffic and counters against the reference model

class rsf_scoreboard;
  rsf_ref_model model;
  rsf_tb_config cfg;
  int errors;
  int delivered_count;
  int lost_count;
  longint delivered_bytes[RSF_NUM_EP];
  longint delivered_packets[RSF_NUM_EP];
  bit endpoint_in_reset[RSF_NUM_EP];

  // Data cells of one flow are printed at both ends of the planes with +trace_flow=<index>
  int trace_flow = -1;

  // Tests with a scheduled class allow scheduled cells on the planes
  bit sched_allowed;
  longint sched_cells[TB_NUM_PLANES];

  // Sequence numbers a flow may skip, for cells a test made uncorrectable at the source
  int seq_skips[TB_NUM_FLOWS];
  // Sources whose scheduled cells may be dropped at their load by a plane going down, which shows
  // as a skip in the scheduled sequence
  bit sched_load_drops[RSF_NUM_EP];
  int sched_skips[RSF_NUM_EP];
  // Scheduled cells on the host ports
  bit egress_hold[RSF_NUM_EP];
  bit egress_ready_before[RSF_NUM_EP];
  int egress_beats[RSF_NUM_EP][RSF_NUM_EP*RSF_NUM_CLASSES];
  int shown_seq[TB_NUM_FLOWS];
  bit shown_seq_valid[TB_NUM_FLOWS];
  int sched_checked;
  longint sched_worst_dev;
  int stamp_errors;
  int aborted_packets;
  longint abort_edges[$];

  function new(rsf_ref_model predictor, rsf_tb_config settings);
    model = predictor;
    cfg   = settings;
    void'($value$plusargs("trace_flow=%d", trace_flow));
  endfunction

  function void trace(string where, int plane, rsf_cell item, longint now);
    rsf_hdr_t h = rsf_decode_hdr(item.hdr);
    if (h.kind != RSF_KIND_CREDIT || rsf_flow(h.src, h.dst, h.cls) != trace_flow) return;
    $display("trace %0d: %s plane %0d seq %0d packet %0d SOP %0d EOP %0d", now, where, plane,
             h.seq, item.pkt_no, h.sop, h.eop);
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 30) $display("ERROR [%0t] %s", $time, msg);
    else if (errors == 31) $display("ERROR further errors are not printed");
  endfunction

  // Host egress
  function void delivered(int ep, int tid, int tdest, bit [2:0] tuser, byte unsigned bytes[],
                          longint now);
    int src, dst, cls, pkt_no, flow;
    string err;
    bit found = 0;

    if (tuser[2]) begin
      delivered_abort(ep, tid, tdest, bytes, now);
      return;
    end
    err = rsf_check_packet(bytes, src, dst, cls, pkt_no);
    if (err != "") begin
      error($sformatf("ep%0d: corrupt packet on stream tid %0d tdest %0d: %s", ep, tid, tdest, err
            ));
      return;
    end
    if (dst != ep || src != tid || cls != tdest || tuser[1:0] != cls || tuser[2]) begin
      error($sformatf(
            "ep%0d: packet %0d of flow %0d>%0d c%0d misdelivered (tid %0d tdest %0d tuser %0d)",
            ep,
            pkt_no,
            src,
            dst,
            cls,
            tid,
            tdest,
            tuser
            ));
      return;
    end

    flow = rsf_flow(src, dst, cls);
    while (model.pending[flow].size() > 0) begin
      rsf_packet head = model.pending[flow][0];
      if (head.pkt_no == pkt_no) begin
        found = 1;
        break;
      end
      void'(model.pending[flow].pop_front());
      lost_count++;
      // A scheduled cell on a slow plane can still be on its way when a later packet of its stream
      // leaves, after a forward step put its release before its arrival. Its arrival decides,
      // since a release found then fails the order or presentation checks.
      if (model.sched_in_flight(head)) head.may_lose = 1;
      if (!model.take_sched_cap_drop(head) && !head.may_lose && !head.must_lose)
        error($sformatf(
              "ep%0d: packet %0d of flow %0d>%0d c%0d lost with no fault (next delivered is %0d)%s",
              ep,
              head.pkt_no,
              src,
              dst,
              cls,
              pkt_no,
              sched_fate(head)
              ));
    end
    if (!found) begin
      error($sformatf(
            "ep%0d: packet %0d of flow %0d>%0d c%0d is a duplicate or out of order",
            ep,
            pkt_no,
            src,
            dst,
            cls
            ));
      return;
    end
    begin
      rsf_packet p = model.pending[flow].pop_front();
      if (p.must_lose)
        error($sformatf(
              "ep%0d: packet %0d of flow %0d>%0d c%0d delivered although a cell was lost (%s)",
              ep,
              pkt_no,
              src,
              dst,
              cls,
              p.loss_reason
              ));
      p.deliver_time = now;
    end
    delivered_count++;
    delivered_bytes[ep] += bytes.size();
    delivered_packets[ep]++;
  endfunction

  // What the model knows of the first cell of a scheduled packet
  function string sched_fate(rsf_packet p);
    longint key = model.sched_key(p.src, p.dst, p.cls, p.pkt_no, 0);
    rsf_sched_cell c;
    if (!model.sched_cells.exists(key)) return "";
    c = model.sched_cells[key];
    return $sformatf(", its first cell sent in cycle %0d on plane %0d, arrived %0d, due %0d, verdict %0d, reason %0d, shown %0d",
                     c.sent, c.plane, c.arrived, c.due, c.verdict, c.reason, c.shown);
  endfunction

  // A scheduled packet closed early with an abort beat; what came before it must be whole cells
  // of one scheduled packet that the model expected to lose a cell
  function void delivered_abort(int ep, int tid, int tdest, byte unsigned bytes[], longint now);
    int src, dst, cls, pkt_no, len, cell_no, flow;
    bit [RSF_CELL_BITS-1:0] head = '0;
    rsf_packet p = null;

    if (bytes.size() == 0 || bytes.size() % RSF_CELL_BYTES != 0) begin
      error($sformatf("ep%0d: aborted packet of %0d bytes on stream tid %0d tdest %0d", ep,
                      bytes.size(), tid, tdest));
      return;
    end
    for (int k = 0; k < rsf_packet::TAG_BYTES; k++) head[8*k+:8] = bytes[k];
    if (!rsf_parse_tag(head, src, dst, cls, pkt_no, len, cell_no) || src != tid || cls != tdest ||
        dst != ep || cell_no != 0) begin
      error($sformatf("ep%0d: aborted packet on stream tid %0d tdest %0d starts with a foreign cell",
                      ep, tid, tdest));
      return;
    end
    for (int n = 1; n * RSF_CELL_BYTES < bytes.size(); n++) begin
      int s2, d2, c2, p2, l2, n2;
      bit [RSF_CELL_BITS-1:0] chunk = '0;
      for (int k = 0; k < rsf_packet::TAG_BYTES; k++) chunk[8*k+:8] = bytes[n*RSF_CELL_BYTES+k];
      if (!rsf_parse_tag(chunk, s2, d2, c2, p2, l2, n2) || p2 != pkt_no || n2 != n || s2 != src ||
          c2 != cls)
        error($sformatf("ep%0d: cell %0d of aborted packet %0d of flow %0d>%0d c%0d is foreign",
                        ep, n, pkt_no, src, dst, cls));
    end

    flow = rsf_flow(src, dst, cls);
    while (model.pending[flow].size() > 0) begin
      rsf_packet head_packet = model.pending[flow].pop_front();
      if (head_packet.pkt_no == pkt_no) begin
        p = head_packet;
        break;
      end
      lost_count++;
      if (!model.take_sched_cap_drop(head_packet) && !head_packet.may_lose &&
          !head_packet.must_lose)
        error($sformatf("ep%0d: packet %0d of flow %0d>%0d c%0d lost with no fault", ep,
                        head_packet.pkt_no, src, dst, cls));
    end
    if (p == null) begin
      error($sformatf("ep%0d: aborted packet %0d of flow %0d>%0d c%0d is a duplicate or out of order",
                      ep, pkt_no, src, dst, cls));
      return;
    end
    if (!p.must_lose && !p.may_lose)
      error($sformatf("ep%0d: packet %0d of flow %0d>%0d c%0d aborted with no cell dropped", ep,
                      pkt_no, src, dst, cls));

    // Only scheduled packets may be cut short. A credit packet is dropped whole.
    if (!model.sched_on || (model.class_mode(src, cls, p.accept_time) != RSF_MODE_SCHED &&
                            model.class_mode(src, cls, now) != RSF_MODE_SCHED))
      error($sformatf("ep%0d: credit packet %0d of flow %0d>%0d c%0d cut short by an abort beat",
                      ep, pkt_no, src, dst, cls));
    p.deliver_time = now;
    aborted_packets++;
    lost_count++;
    $display("ep%0d: packet %0d of flow %0d>%0d c%0d aborted at cycle %0d after %0d bytes", ep,
             pkt_no, src, dst, cls, now, bytes.size());
  endfunction

  // Cell complete at a plane input; returns 0 pass, 1 drop, 2 corrupt
  function int link_in(int plane, int ep, rsf_cell item, longint now);
    rsf_hdr_t h = rsf_decode_hdr(item.hdr);
    check_stamp(ep, h, now - (RSF_CELL_BEATS - 1));
    if (!link_check(plane, ep, item, now)) return 1;
    if (h.kind == RSF_KIND_CTRL && item.payload[RSF_CTL_RESTART])
      model.announcement_sent(ep, now - (RSF_CELL_BEATS - 1));
    else if (h.kind == RSF_KIND_CTRL && !item.payload[RSF_CTL_CLOSE])
      model.normal_sent[ep] = 1;
    trace("in", plane, item, now);
    return model.match_fault(plane, ep, rsf_decode_hdr(item.hdr), item.payload, now);
  endfunction

  // Checks a cell the endpoint sent, also into a dead plane, because it has used its sequence
  // number either way. Returns 0 when the header cannot be trusted.
  function bit link_check(int plane, int ep, rsf_cell item, longint now = -1);
    rsf_hdr_t h = rsf_decode_hdr(item.hdr);

    if (!rsf_hdr_crc_ok(item.hdr)) begin
      error($sformatf("plane %0d: ep%0d sent header %016x with a bad CRC-8", plane, ep, item.hdr));
      return 0;
    end
    if ((h.kind == RSF_KIND_KEEPALIVE || h.kind == RSF_KIND_CTRL) &&
        (h.cls != 0 || !h.sop || !h.eop || h.size != 0 ||
         rsf_crc16(
            item.payload
        ) != item.payload[RSF_CTL_CRC_HI:RSF_CTL_CRC_LO]))
      error($sformatf(
            "plane %0d: ep%0d sent kind %0d, header %016x, with a bad CRC-16 or flags",
            plane,
            ep,
            h.kind,
            item.hdr
            ));
    case (h.kind)
      RSF_KIND_KEEPALIVE: begin
        model.keepalive_cells[plane]++;
        if (h.seq != 0)
          error($sformatf("plane %0d: keepalive from ep%0d with sequence %0d", plane, ep, h.seq));
        if (h.src != ep || h.dst != ep)
          error($sformatf(
                "plane %0d: keepalive from ep%0d addressed %0d>%0d", plane, ep, h.src, h.dst));
        if (item.payload[RSF_KA_PLANE_HI:RSF_KA_PLANE_LO] != plane)
          error($sformatf(
                "plane %0d: keepalive from ep%0d names plane %0d",
                plane,
                ep,
                item.payload[RSF_KA_PLANE_HI:RSF_KA_PLANE_LO]
                ));
      end
      RSF_KIND_CTRL: begin
        model.ctrl_cells[plane]++;
        if (h.src != ep)
          error($sformatf("plane %0d: control cell from ep%0d claims source %0d", plane, ep, h.src
                ));
      end
      RSF_KIND_CREDIT: begin
        model.data_cells[plane]++;
        item.pkt_no = check_data_cell(plane, ep, h, item.payload);
        if (item.pkt_no >= 0) check_packet_kind(h, item.pkt_no);
      end
      default: sched_cell_in(plane, ep, h, item.payload, now);
    endcase
    return 1;
  endfunction

  // Returns the packet number the cell belongs to
  function int check_data_cell(int plane, int ep, rsf_hdr_t h, bit [RSF_CELL_BITS-1:0] payload);
    int src, dst, cls, pkt_no, len, cell_no, cells, flow;
    flow = rsf_flow(h.src, h.dst, h.cls);
    if (h.src != ep)
      error($sformatf("plane %0d: data cell from ep%0d claims source %0d", plane, ep, h.src));
    // An EOP cell of fewer than 12 bytes holds only part of its signature
    if (rsf_parse_tag(payload, src, dst, cls, pkt_no, len, cell_no)) begin
      model.last_pkt[flow] = pkt_no;
      if (src != h.src || dst != h.dst || cls != h.cls)
        error($sformatf(
              "plane %0d: cell of flow %0d>%0d c%0d sent as %0d>%0d c%0d",
              plane,
              src,
              dst,
              cls,
              h.src,
              h.dst,
              h.cls
              ));
      cells = (len + RSF_CELL_BYTES - 1) / RSF_CELL_BYTES;
      if (h.sop != (cell_no == 0) || h.eop != (cell_no == cells - 1))
        error($sformatf(
              "plane %0d: cell %0d of %0d of packet %0d flow %0d>%0d c%0d has SOP %0d EOP %0d",
              plane,
              cell_no,
              cells,
              pkt_no,
              src,
              dst,
              cls,
              h.sop,
              h.eop
              ));
      if (h.eop && h.size != (len % RSF_CELL_BYTES))
        error($sformatf("plane %0d: EOP cell of a %0d-byte packet says size %0d", plane, len, h.size
              ));
      if (h.sop && !h.eop && h.size != cells)
        error($sformatf(
              "plane %0d: SOP cell of a %0d-cell packet says length %0d", plane, cells, h.size));
    end else if (!h.eop || h.sop || h.size == 0 || h.size >= 12) begin
      error($sformatf(
            "plane %0d: data cell %0d>%0d c%0d seq %0d carries no signature",
            plane,
            h.src,
            h.dst,
            h.cls,
            h.seq
            ));
      pkt_no = -1;
    end else begin
      pkt_no = model.last_pkt[flow];
    end

    // Sequence numbers of a flow are used once each and in order
    if (model.seq_valid[flow] && h.seq != model.seq_next[flow] && seq_skips[flow] > 0 &&
        rsf_seq_diff(h.seq, model.seq_next[flow]) <= seq_skips[flow]) begin
      seq_skips[flow] -= rsf_seq_diff(h.seq, model.seq_next[flow]);
      model.seq_next[flow] = h.seq;
    end
    if (model.seq_valid[flow] && h.seq != model.seq_next[flow])
      error($sformatf(
            "plane %0d: flow %0d>%0d c%0d sent seq %0d, expected %0d",
            plane,
            h.src,
            h.dst,
            h.cls,
            h.seq,
            model.seq_next[flow]
            ));
    model.seq_next[flow]  = (h.seq + 1) % TB_SEQ_MOD;
    model.seq_valid[flow] = 1;

    // Never beyond the limit the source has received
    if (model.limit_valid[flow]) begin
      int room = rsf_seq_diff(model.limit[flow], h.seq);
      if (room == 0 || room >= RSF_SEQ_HALF)
        error($sformatf(
              "plane %0d: flow %0d>%0d c%0d sent seq %0d at or beyond limit %0d",
              plane,
              h.src,
              h.dst,
              h.cls,
              h.seq,
              model.limit[flow]
              ));
    end
    return pkt_no;
  endfunction

  // Every cell of a packet has the kind of its first cell
  function void check_packet_kind(rsf_hdr_t h, int pkt_no);
    longint key = model.packet_key(rsf_flow(h.src, h.dst, h.cls), pkt_no);
    if (!model.packet_kind.exists(key)) model.packet_kind[key] = h.kind;
    else if (model.packet_kind[key] != h.kind)
      error($sformatf("packet %0d of flow %0d>%0d c%0d mixes cell kinds %0d and %0d", pkt_no, h.src,
                      h.dst, h.cls, model.packet_kind[key], h.kind));
  endfunction

  // Credit and control cells carry the send time, which counts every cycle and never steps.
  // Stamps of scheduled cells and keepalives of locked endpoints follow the timebase of the model,
  // which the first such stamp after the lock anchors. One cycle either side of a step is allowed
  // for the realignment itself.
  longint send_anchor_cycle[TB_NUM_EP];
  int send_anchor_stamp[TB_NUM_EP];
  bit send_anchored[TB_NUM_EP];

  function void check_stamp(int ep, rsf_hdr_t h, longint sent);
    longint expected;
    bit near_step = 0;
    if (h.kind == RSF_KIND_CREDIT || h.kind == RSF_KIND_CTRL) begin
      if (!send_anchored[ep] || model.was_reset[ep]) begin
        send_anchor_cycle[ep] = sent;
        send_anchor_stamp[ep] = h.stamp;
        send_anchored[ep] = !model.was_reset[ep];
      end else if (h.stamp != ((longint'(send_anchor_stamp[ep]) + sent - send_anchor_cycle[ep]) & 64'hFF_FFFF)) begin
        stamp_errors++;
        if (stamp_errors <= 5)
          error($sformatf("ep%0d: kind %0d cell sent in cycle %0d has stamp %06x, send time %06x",
                          ep, h.kind, sent, h.stamp,
                          (longint'(send_anchor_stamp[ep]) + sent - send_anchor_cycle[ep]) & 64'hFF_FFFF));
      end
      return;
    end
    if (!model.sched_on || !model.locked[ep] || model.lock_pulse < 0) return;
    if (!model.timebase_known()) begin
      longint latency;
      if (sent < model.lock_pulse + 16) return;
      latency = model.learn_timebase(h.stamp, sent);
      $display("timebase reads TB_LOAD %0d cycles after the locking pulse at the pins (cycle %0d)",
               latency, model.lock_pulse);
      if (latency < 1 || latency > 8)
        error($sformatf("ep%0d: stamp %06x in cycle %0d puts the load %0d cycles after the pulse",
                        ep, h.stamp, sent, latency));
      return;
    end
    if (sent < model.step_edge[0]) return;
    for (int i = 1; i < model.step_edge.size(); i++)
    if (sent >= model.step_edge[i] - 1 && sent <= model.step_edge[i] + 1) near_step = 1;
    expected = model.time_at(sent) & 64'hFF_FFFF;
    if (h.stamp != expected && !near_step) begin
      stamp_errors++;
      if (stamp_errors <= 5)
        error($sformatf("ep%0d: kind %0d cell sent in cycle %0d has stamp %06x, timebase %06x", ep,
                        h.kind, sent, h.stamp, expected));
    end
  endfunction

  // A scheduled cell at a plane input, sent in cycle now - 17
  function void sched_cell_in(int plane, int ep, rsf_hdr_t h, bit [RSF_CELL_BITS-1:0] payload,
                              longint now);
    int src, dst, cls, pkt_no, len, cell_no, cells, flow;
    int expected_seq;
    bit open_gap = 0;
    rsf_packet p;
    rsf_sched_cell c;
    if (h.kind != RSF_KIND_SCHED) begin
      error($sformatf("plane %0d: ep%0d sent a cell of unknown kind %0d", plane, ep, h.kind));
      return;
    end
    sched_cells[plane]++;
    if (!model.sched_on) begin
      error($sformatf("plane %0d: unexpected scheduled cell from ep%0d", plane, ep));
      return;
    end
    if (h.src != ep)
      error($sformatf("plane %0d: scheduled cell from ep%0d claims source %0d", plane, ep, h.src));
    if (!model.locked[ep])
      error($sformatf("plane %0d: ep%0d sent a scheduled cell while not locked", plane, ep));
    if (!rsf_parse_tag(payload, src, dst, cls, pkt_no, len, cell_no)) begin
      error($sformatf("plane %0d: scheduled cell %0d>%0d c%0d seq %0d carries no signature", plane,
                      h.src, h.dst, h.cls, h.seq));
      return;
    end
    cells = (len + RSF_CELL_BYTES - 1) / RSF_CELL_BYTES;
    if (src != h.src || dst != h.dst || cls != h.cls)
      error($sformatf("plane %0d: scheduled cell of flow %0d>%0d c%0d sent as %0d>%0d c%0d", plane,
                      src, dst, cls, h.src, h.dst, h.cls));
    if (h.sop != (cell_no == 0) || h.eop != (cell_no == cells - 1) ||
        (h.eop && h.size != (len % RSF_CELL_BYTES)) || (h.sop && !h.eop && h.size != cells))
      error($sformatf("plane %0d: scheduled cell %0d of %0d (%0d bytes) has SOP %0d EOP %0d size %0d",
                      plane, cell_no, cells, len, h.sop, h.eop, h.size));

    // Own sequence per flow, from 0 after reset
    flow = rsf_flow(h.src, h.dst, h.cls);
    expected_seq = model.sched_seq_valid[flow] ? model.sched_seq_next[flow] : 0;
    if (h.seq != expected_seq) begin
      int skip = rsf_seq_diff(h.seq, expected_seq);
      if (sched_load_drops[ep] && model.sched_seq_valid[flow] && skip < RSF_SEQ_HALF &&
          model.sched_source_skip(h, skip, pkt_no, cell_no, len, now, open_gap))
        sched_skips[ep] += skip;
      else
        error($sformatf("plane %0d: scheduled flow %0d>%0d c%0d sent seq %0d, expected %0d",
                        plane, h.src, h.dst, h.cls, h.seq, expected_seq));
    end
    model.sched_seq_next[flow]  = (h.seq + 1) % TB_SEQ_MOD;
    model.sched_seq_valid[flow] = 1;
    model.sched_last_pkt[flow]  = pkt_no;
    model.sched_last_cell[flow] = cell_no;
    model.sched_last_len[flow]  = len;
    if (cell_no == 0) model.sched_packet_started(flow, pkt_no);
    check_packet_kind(h, pkt_no);

    if (now < 0) begin
      model.sched_lost++;
      p = model.find_pending(h.src, h.dst, h.cls, pkt_no);
      if (p != null) begin
        p.must_lose   = 1;
        p.loss_reason = "scheduled cell sent into a dead plane";
      end
      return;
    end
    c = model.sched_sent(plane, h, pkt_no, cell_no, len, now - (RSF_CELL_BEATS - 1));
    c.after_open_gap = open_gap;
  endfunction

  // Cell starts on a plane output toward ep
  function void link_out(int plane, int ep, rsf_cell item, longint now);
    rsf_hdr_t h = rsf_decode_hdr(item.hdr);
    trace("out", plane, item, now);
    if (endpoint_in_reset[ep] || item.injected) return;
    if (h.kind == RSF_KIND_SCHED && !item.corrupted) begin
      int src, dst, cls, pkt_no, len, cell_no;
      longint key;
      if (rsf_parse_tag(item.payload, src, dst, cls, pkt_no, len, cell_no)) begin
        key = model.sched_key(h.src, h.dst, h.cls, pkt_no, cell_no);
        if (model.sched_cells.exists(key))
          model.sched_arrival(model.sched_cells[key], now + RSF_CELL_BEATS);
      end
      return;
    end
    if (item.corrupted) begin
      model.exp_drop[ep][RSF_DROP_RX_HDR_CRC]++;
      if (h.kind == RSF_KIND_CREDIT && item.pkt_no >= 0)
        model.cell_lost(h.src, h.dst, h.cls, item.pkt_no, $sformatf(
                        "header corrupted on plane %0d", plane));
      return;
    end
    if (h.kind == RSF_KIND_CTRL) void'(model.control_delivered(ep, h, item.payload, now, plane));
  endfunction

  // Cell removed by the plane model (injected drop, dead plane or link)
  function void link_lost(int plane, rsf_cell item, string why);
    rsf_hdr_t h = rsf_decode_hdr(item.hdr);
    if (h.kind == RSF_KIND_CREDIT && item.pkt_no >= 0)
      model.cell_lost(h.src, h.dst, h.cls, item.pkt_no, $sformatf("%s on plane %0d", why, plane),
                      item.hdr[RSF_HDR_SOP], item.hdr[RSF_HDR_EOP]);
  endfunction

  // Credit cell queued toward a plane its destination holds down
  function void link_unsure(int plane, rsf_cell item);
    rsf_hdr_t h = rsf_decode_hdr(item.hdr);
    if (item.pkt_no >= 0)
      model.cell_unsure(h.src, h.dst, h.cls, item.pkt_no, $sformatf(
                        "sent on plane %0d while ep%0d held it down", plane, h.dst));
  endfunction

  // Host egress port of ep in one cycle, sampled at the clock edge now
  function void sched_egress(int ep, longint now, bit tvalid, bit tready, bit [RSF_AXIS_W-1:0] tdata,
                             bit [RSF_AXIS_KEEP_W-1:0] tkeep, bit tlast, int tid, int tdest,
                             bit [2:0] tuser);
    rsf_sched_due list = model.take_due(ep, now);
    int stream = tid * RSF_NUM_CLASSES + tdest;
    bit fresh = tvalid && !egress_hold[ep];

    // A due cell is dropped when the host held tready low in the cycle before
    if (list != null && !egress_ready_before[ep])
      foreach (list.cells[i])
      if (list.cells[i].verdict == SCHED_RELEASE || list.cells[i].verdict == SCHED_EITHER)
        model.sched_held_off(list.cells[i], egress_hold[ep]);

    if (fresh) begin
      if (tuser[2]) sched_abort_beat(ep, now, tid, tdest, list);
      else if (egress_beats[ep][stream] % RSF_AXIS_BEATS_PER_CELL == 0)
        sched_first_beat(ep, now, tdata, tid, tdest);
    end
    if (tvalid && tready) egress_beats[ep][stream] = tlast ? 0 : egress_beats[ep][stream] + 1;
    egress_hold[ep] = tvalid && !tready;
    egress_ready_before[ep] = tready;

    if (list == null) return;
    foreach (list.cells[i]) begin
      rsf_sched_cell c = list.cells[i];
      if (c.verdict == SCHED_RELEASE && !c.held_off && c.shown < 0)
        error($sformatf(
              "ep%0d: scheduled cell %0d of packet %0d of flow %0d>%0d c%0d (stamp %06x, D %0d) not presented in cycle %0d",
              ep, c.cell_no, c.pkt_no, c.src, c.dst, c.cls, c.stamp, c.delay, now));
      if (c.verdict == SCHED_DISCARD && c.abort_here && !c.abort_seen && !c.held_off)
        error($sformatf("ep%0d: no abort beat for packet %0d of flow %0d>%0d c%0d in cycle %0d", ep,
                        c.pkt_no, c.src, c.dst, c.cls, now));
    end
  endfunction

  function void sched_first_beat(int ep, longint now, bit [RSF_AXIS_W-1:0] tdata, int tid,
                                 int tdest);
    int src, dst, cls, pkt_no, len, cell_no, flow;
    longint key;
    longint deviation;
    rsf_sched_cell c;
    bit [RSF_CELL_BITS-1:0] head = '0;

    head[RSF_AXIS_W-1:0] = tdata;
    if (!rsf_parse_tag(head, src, dst, cls, pkt_no, len, cell_no)) return;
    key = model.sched_key(src, dst, cls, pkt_no, cell_no);
    if (!model.sched_cells.exists(key)) return;
    c = model.sched_cells[key];
    if (c.shown >= 0) begin
      error($sformatf("ep%0d: scheduled cell %0d of packet %0d of flow %0d>%0d c%0d shown twice", ep,
                      cell_no, pkt_no, src, dst, cls));
      return;
    end
    c.shown = now;
    model.sched_shown[ep]++;
    if (ep != c.dst || tid != c.src || tdest != c.cls)
      error($sformatf("ep%0d: scheduled cell of flow %0d>%0d c%0d shown on tid %0d tdest %0d", ep,
                      c.src, c.dst, c.cls, tid, tdest));
    if (c.verdict == SCHED_DROP || c.verdict == SCHED_DISCARD || c.held_off || c.due < 0) begin
      error($sformatf(
            "ep%0d: scheduled cell %0d of packet %0d of flow %0d>%0d c%0d shown in cycle %0d although dropped (reason %0d)",
            ep, cell_no, pkt_no, src, dst, cls, now, c.reason));
      return;
    end

    deviation = (c.due_alt >= 0 && now == c.due_alt) ? 0 : now - c.due;
    if ((deviation < 0 ? -deviation : deviation) > sched_worst_dev)
      sched_worst_dev = deviation < 0 ? -deviation : deviation;
    sched_checked++;
    if (deviation != 0)
      error($sformatf(
            "ep%0d: scheduled cell %0d of packet %0d of flow %0d>%0d c%0d (stamp %06x, D %0d) shown in cycle %0d, due in %0d",
            ep, cell_no, pkt_no, src, dst, cls, c.stamp, c.delay, now, c.due));

    // Cells of one stream leave in sequence order
    flow = rsf_flow(src, dst, cls);
    if (shown_seq_valid[flow] && (rsf_seq_diff(c.seq, shown_seq[flow]) == 0 ||
                                  rsf_seq_diff(c.seq, shown_seq[flow]) >= RSF_SEQ_HALF))
      error($sformatf("ep%0d: scheduled seq %0d of flow %0d>%0d c%0d shown after seq %0d", ep, c.seq,
                      src, dst, cls, shown_seq[flow]));
    shown_seq[flow] = c.seq;
    shown_seq_valid[flow] = 1;
  endfunction

  function void sched_abort_beat(int ep, longint now, int tid, int tdest, rsf_sched_due list);
    int flow = rsf_flow(tid, ep, tdest);
    bit expected = model.stream_cut[flow];
    model.stream_cut[flow] = 0;
    abort_edges.push_back(now);
    if (list != null)
      foreach (list.cells[i]) begin
        rsf_sched_cell c = list.cells[i];
        if (c.src != tid || c.cls != tdest) continue;
        if (c.verdict == SCHED_DISCARD && c.abort_here) begin
          c.abort_seen = 1;
          expected = 1;
        end
        if (c.verdict == SCHED_EITHER) expected = 1;
      end
    if (!expected)
      error($sformatf("ep%0d: abort beat on tid %0d tdest %0d in cycle %0d not expected", ep, tid,
                      tdest, now));
  endfunction

  // End of a scheduled test: every cell accounted for, every stamp in a slot of its calendar, and
  // the figure line. The specification puts slot 0 at the boundary but does not say whether phase
  // 0 is the boundary cycle itself, so the lag of phase 0 is taken from the first cell and must
  // then hold for every cell.
  function void sched_report(int min_checked);
    longint phase_lag = -1;
    int unsettled = 0;
    int off_calendar = 0;
    int either = 0;
    int dropped = 0;
    foreach (model.sched_list[i]) begin
      rsf_sched_cell c = model.sched_list[i];
      if (c.verdict == SCHED_EITHER) either++;
      if (c.verdict == SCHED_DROP) dropped++;
      if (c.verdict == SCHED_IN_FLIGHT || (c.verdict == SCHED_RELEASE && !c.held_off && c.shown < 0)) begin
        unsettled++;
        if (unsettled <= 5)
          error($sformatf("scheduled cell %0d of packet %0d of flow %0d>%0d c%0d sent in cycle %0d never %s",
                          c.cell_no, c.pkt_no, c.src, c.dst, c.cls, c.sent,
                          c.verdict == SCHED_IN_FLIGHT ? "arrived" : "left"));
      end
      if (c.stamp_time >= 0) begin
        longint shifted;
        longint offset_in_sf;
        longint slot;
        rsf_sched_calendar calendar;
        bit [7:0] entry;
        if (phase_lag < 0)
          phase_lag = ((c.stamp_time - model.tb_load) % RSF_SLOT_CYCLES - RSF_PLANE_OFFSET * c.plane +
                       RSF_SLOT_CYCLES) % RSF_SLOT_CYCLES;
        shifted = c.stamp_time - phase_lag;
        offset_in_sf = (shifted - model.tb_load) % RSF_SF_CYCLES;
        slot = offset_in_sf / RSF_SLOT_CYCLES;
        calendar = model.calendar_at(c.src, model.superframe_of(shifted));
        entry = calendar == null ? 8'h00 : calendar.entry[c.plane][slot];
        if (offset_in_sf % RSF_SLOT_CYCLES != RSF_PLANE_OFFSET * c.plane || !entry[RSF_CAL_VALID] ||
            entry[RSF_CAL_DST_HI:RSF_CAL_DST_LO] != c.dst ||
            entry[RSF_CAL_CLASS_HI:RSF_CAL_CLASS_LO] != c.cls) begin
          off_calendar++;
          if (off_calendar <= 5)
            error($sformatf(
                  "ep%0d: scheduled cell to ep%0d c%0d on plane %0d at phase %0d of slot %0d of superframe %0d, calendar entry %02x",
                  c.src, c.dst, c.cls, c.plane, offset_in_sf % RSF_SLOT_CYCLES, slot,
                  model.superframe_of(shifted), entry));
        end
      end
    end
    check_partition();
    $display("scheduled cells: %0d sent, %0d dropped as predicted, %0d close to a rule, %0d aborted packets",
             model.sched_list.size(), dropped, either, aborted_packets);
    if (phase_lag >= 0) $display("slot phase 0 lies %0d cycles after the boundary", phase_lag);
    $display("SCHED cells=%0d worst_dev=%0d", sched_checked, sched_worst_dev);
    if (sched_checked < min_checked)
      error($sformatf("only %0d scheduled cells reached a host port, the test needs %0d",
                      sched_checked, min_checked));
  endfunction

  // A cell that reached a host port was held in the partition at least from the latest cycle of its
  // admission, SCHED_RX_SLACK after its last beat arrived, to its release decision 5 cycles before
  // its first beat. At no time may more such cells be held at one destination than its partition.
  function void check_partition();
    for (int ep = 0; ep < RSF_NUM_EP; ep++) begin
      longint starts[$];
      longint ends[$];
      int ended = 0;
      int most = 0;
      foreach (model.sched_list[i]) begin
        rsf_sched_cell c = model.sched_list[i];
        if (c.dst != ep || c.shown < 0 || c.arrived < 0) continue;
        if (c.arrived + rsf_ref_model::SCHED_RX_SLACK >= c.shown - 5) continue;
        starts.push_back(c.arrived + rsf_ref_model::SCHED_RX_SLACK);
        ends.push_back(c.shown - 5);
      end
      starts.sort();
      ends.sort();
      foreach (starts[i]) begin
        while (ended < ends.size() && ends[ended] <= starts[i]) ended++;
        if (i + 1 - ended > most) most = i + 1 - ended;
      end
      if (starts.size() != 0)
        $display("ep%0d: at least %0d released cells held at once, partition %0d", ep, most,
                 model.sched_part[ep]);
      if (most > model.sched_part[ep])
        error($sformatf("ep%0d: %0d released cells were held at once in a partition of %0d", ep,
                        most, model.sched_part[ep]));
    end
  endfunction

  // Packets still pending at the end
  function void check_end();
    foreach (model.pending[f]) begin
      foreach (model.pending[f][i]) begin
        rsf_packet p = model.pending[f][i];
        if (model.take_sched_cap_drop(p) || p.may_lose || p.must_lose) lost_count++;
        else
          error($sformatf(
                "packet %0d of flow %0d>%0d c%0d (%0d bytes, accepted at %0d) never delivered",
                p.pkt_no,
                p.src,
                p.dst,
                p.cls,
                p.len,
                p.accept_time
                ));
      end
    end
  endfunction

  // Drop counters read over APB against the model
  function void check_drops(int ep, int counts[RSF_NUM_DROPS]);
    int group = counts[RSF_DROP_RSM_GAP] + counts[RSF_DROP_RSM_NO_SOP] + counts[RSF_DROP_RSM_LENGTH];
    bit [RSF_NUM_DROPS-1:0] group_mask = 0;
    int stale_low, stale_high;
    int peer_low[RSF_NUM_EP];
    int peer_high[RSF_NUM_EP];
    group_mask[RSF_DROP_RSM_GAP] = 1;
    group_mask[RSF_DROP_RSM_NO_SOP] = 1;
    group_mask[RSF_DROP_RSM_LENGTH] = 1;

    model.ctl_stale_range(ep, stale_low, stale_high, peer_low, peer_high);
    for (int peer = 0; peer < RSF_NUM_EP; peer++)
      if (model.ctl_log[ep][peer].size() != 0)
        $display("ep%0d: control cells from ep%0d %0d, CTL_STALE from them %0d to %0d", ep, peer,
                 model.ctl_log[ep][peer].size(), peer_low[peer], peer_high[peer]);

    // The model drops a normal cell as quiet up to the cycle in which it sees the quiet period
    // end, later than the design can, so its own count is only reported against the range.
    if (model.exp_drop[ep][RSF_DROP_CTL_STALE] < stale_low ||
        model.exp_drop[ep][RSF_DROP_CTL_STALE] > stale_high)
      $display("ep%0d: model counts %0d CTL_STALE, outside the allowed %0d to %0d", ep,
               model.exp_drop[ep][RSF_DROP_CTL_STALE], stale_low, stale_high);

    for (int r = 0; r < RSF_NUM_DROPS; r++) begin
      bit ranged = r == RSF_DROP_CTL_STALE;
      int late = r == RSF_DROP_ROB_WINDOW ? model.window_maybe[ep] : 0;
      string late_text = late != 0 ? $sformatf(" + up to %0d", late) : "";
      string range_text = "";
      string free_text = "";
      int distance = counts[r] - model.exp_drop[ep][r];
      if (ranged) range_text = $sformatf(", allowed %0d to %0d", stale_low, stale_high);
      if (model.free_mask[ep][r]) free_text = ", not predicted";
      if (counts[r] != 0 || model.exp_drop[ep][r] != 0 || (ranged && stale_high != 0) || late != 0)
        $display(
            "ep%0d drop counter %0d: %0d (model %0d%s%s%s)",
            ep,
            r,
            counts[r],
            model.exp_drop[ep][r],
            range_text,
            late_text,
            free_text
        );
      if (model.free_mask[ep][r] || group_mask[r]) continue;
      if (model.sched_on && is_sched_reason(r)) continue;
      if (ranged) begin
        if (counts[r] < stale_low || counts[r] > stale_high) begin
          error($sformatf("ep%0d: drop counter %0d reads %0d, allowed %0d to %0d (model %0d)", ep,
                          r, counts[r], stale_low, stale_high, model.exp_drop[ep][r]));
          dump_ctl(ep);
        end
      end else if (distance > late || distance < 0 ||
                   (counts[r] == 0 && model.exp_drop[ep][r] != 0))
        error($sformatf(
              "ep%0d: drop counter %0d reads %0d, model expects %0d%s",
              ep,
              r,
              counts[r],
              model.exp_drop[ep][r],
              late_text
              ));
    end
    if (model.sched_on) check_sched_drops(ep, counts);
    if ((model.free_mask[ep] & group_mask) == 0 &&
        (group < model.gap_group(ep) || group > model.gap_group(ep) + model.gap_maybe[ep]))
      error($sformatf(
            "ep%0d: reassembly gap, no-SOP and length drops total %0d, model expects %0d%s",
            ep,
            group,
            model.gap_group(ep),
            model.gap_maybe[ep] != 0 ? $sformatf(" + up to %0d", model.gap_maybe[ep]) : ""
            ));
  endfunction

  // Control cells at ep that can change a stale verdict: announcements, cells behind the newest
  // sequence seen and cells near the quiet end, each with its neighbours within the order window
  function void dump_ctl(int ep);
    localparam int WINDOW = rsf_ref_model::CTL_ORDER_WINDOW;
    $display("ep%0d: quiet period ends between cycles %0d and %0d", ep, model.quiet_from[ep],
             model.quiet_until[ep]);
    for (int peer = 0; peer < RSF_NUM_EP; peer++) begin
      rsf_ctl_arrival_t cells[$] = model.ctl_log[ep][peer];
      bit notable[] = new[cells.size()];
      bit shown[] = new[cells.size()];
      int newest = -1;
      int lines = 0;

      foreach (cells[i]) begin
        int diff = newest < 0 ? 1 : rsf_seq_diff(cells[i].seq, newest);
        notable[i] = cells[i].restart || diff == 0 || diff >= RSF_SEQ_HALF ||
            (cells[i].start + RSF_CELL_BEATS + WINDOW > model.quiet_from[ep] &&
             cells[i].start < model.quiet_until[ep]);
        if (!cells[i].restart && (diff != 0 && diff < RSF_SEQ_HALF)) newest = cells[i].seq;
        if (cells[i].restart) newest = cells[i].seq;
      end
      foreach (cells[i])
        if (notable[i])
          foreach (cells[j])
            if (cells[j].start > cells[i].start - WINDOW && cells[j].start < cells[i].start + WINDOW)
              shown[j] = 1;
      foreach (cells[i]) begin
        if (!shown[i]) continue;
        if (lines == 200) begin
          $display("ep%0d from ep%0d: more cells left out", ep, peer);
          break;
        end
        $display("ep%0d from ep%0d: cycle %0d plane %0d seq %0d%s", ep, peer, cells[i].start,
                 cells[i].plane, cells[i].seq, cells[i].restart ? " announcement" : "");
        lines++;
      end
    end
  endfunction

  function bit is_sched_reason(int r);
    return (r >= RSF_DROP_SCHED_LATE && r <= RSF_DROP_SCHED_MISMATCH) || r == RSF_DROP_RSM_SCHED_BP;
  endfunction

  // Each scheduled reason lies between the cells the model must drop and those it may drop. Late
  // and close are one group, since the cycle of judgement decides between them. Every cell that
  // reached the destination and did not leave is counted once.
  function void check_sched_drops(int ep, int counts[RSF_NUM_DROPS]);
    int total = 0;
    int low;
    int high;
    for (int r = 0; r < RSF_NUM_DROPS; r++) begin
      if (!is_sched_reason(r)) continue;
      total += counts[r];
      if (r == RSF_DROP_SCHED_LATE || r == RSF_DROP_SCHED_CLOSE) continue;
      low  = model.exp_drop[ep][r];
      high = low + model.sched_maybe[ep][r];
      if (counts[r] < low || counts[r] > high)
        error($sformatf("ep%0d: drop counter %0d reads %0d, model expects %0d to %0d", ep, r,
                        counts[r], low, high));
    end
    low = model.exp_drop[ep][RSF_DROP_SCHED_LATE] + model.exp_drop[ep][RSF_DROP_SCHED_CLOSE];
    high = low + model.sched_maybe[ep][RSF_DROP_SCHED_LATE] + model.sched_maybe[ep][RSF_DROP_SCHED_CLOSE];
    if (counts[RSF_DROP_SCHED_LATE] + counts[RSF_DROP_SCHED_CLOSE] < low ||
        counts[RSF_DROP_SCHED_LATE] + counts[RSF_DROP_SCHED_CLOSE] > high)
      error($sformatf("ep%0d: SCHED_LATE and SCHED_CLOSE read %0d and %0d, model expects %0d to %0d together",
                      ep, counts[RSF_DROP_SCHED_LATE], counts[RSF_DROP_SCHED_CLOSE], low, high));
    if (total != model.sched_arrived[ep] - model.sched_shown[ep] - model.sched_discarded[ep])
      error($sformatf(
            "ep%0d: scheduled drop counters add up to %0d, but %0d cells arrived, %0d left and %0d were discarded with their packet",
            ep, total, model.sched_arrived[ep], model.sched_shown[ep], model.sched_discarded[ep]));
    $display("ep%0d: scheduled cells %0d arrived, %0d left, %0d counted as dropped", ep,
             model.sched_arrived[ep], model.sched_shown[ep], total);
  endfunction

  // Credit conservation at quiescence, from the last accepted requests and grants:
  // the request's next_seq equals the next sequence seen on the links, nothing is queued,
  // 0 <= limit - next_seq <= 64 per window and the unused credit fits the credit space.
  function void check_conservation(int num_ep);
    for (int d = 0; d < num_ep; d++) begin
      int unused_total = 0;
      for (int s = 0; s < num_ep; s++) begin
        for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
          int flow = rsf_flow(s, d, c);
          rsf_ctl_lane_t req = model.last_req[flow];
          int unused;
          if (s == d || !model.seq_valid[flow] || model.ep_dead[s] || model.ep_dead[d]) continue;
          if (!model.req_seen[flow]) begin
            error($sformatf("flow %0d>%0d c%0d: no request seen", s, d, c));
            continue;
          end
          if (!model.limit_valid[flow]) begin
            error($sformatf("flow %0d>%0d c%0d: source holds no valid grant at quiescence", s, d, c
                  ));
            continue;
          end
          if (req.next_seq != model.seq_next[flow])
            error($sformatf(
                  "flow %0d>%0d c%0d: request next_seq %0d, links carried up to %0d",
                  s,
                  d,
                  c,
                  req.next_seq,
                  model.seq_next[flow]
                  ));
          if (req.backlog != 0 || req.pkt_end != req.next_seq || req.req_sync)
            error($sformatf(
                  "flow %0d>%0d c%0d: idle request shows backlog %0d pkt_end %0d sync %0d",
                  s,
                  d,
                  c,
                  req.backlog,
                  req.pkt_end,
                  req.req_sync
                  ));
          unused = rsf_seq_diff(model.limit[flow], req.next_seq);
          if (unused > RSF_WINDOW)
            error($sformatf(
                  "flow %0d>%0d c%0d: limit %0d vs next_seq %0d breaks the window",
                  s,
                  d,
                  c,
                  model.limit[flow],
                  req.next_seq
                  ));
          else unused_total += unused;
        end
      end
      if (unused_total > RSF_ROB_CELLS - cfg.sched_part)
        error($sformatf("ep%0d: unused credit %0d exceeds the credit space", d, unused_total));
      $display("ep%0d: unused credit held by sources at quiescence %0d cells", d, unused_total);
    end
  endfunction
endclass
