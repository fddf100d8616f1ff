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
    string err = rsf_check_packet(bytes, src, dst, cls, pkt_no);
    bit found = 0;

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
      if (!head.may_lose && !head.must_lose)
        error($sformatf(
              "ep%0d: packet %0d of flow %0d>%0d c%0d lost with no fault (next delivered is %0d)",
              ep,
              head.pkt_no,
              src,
              dst,
              cls,
              pkt_no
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

  // Cell complete at a plane input; returns 0 pass, 1 drop, 2 corrupt
  function int link_in(int plane, int ep, rsf_cell item, longint now);
    if (!link_check(plane, ep, item)) return 1;
    trace("in", plane, item, now);
    return model.match_fault(plane, ep, rsf_decode_hdr(item.hdr), item.payload, now);
  endfunction

  // Checks a cell the endpoint sent, also into a dead plane, because it has used its sequence
  // number either way. Returns 0 when the header cannot be trusted.
  function bit link_check(int plane, int ep, rsf_cell item);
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
      end
      default: begin
        if (sched_allowed) sched_cells[plane]++;
        else error($sformatf("plane %0d: unexpected scheduled cell from ep%0d", plane, ep));
      end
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

  // Cell starts on a plane output toward ep
  function void link_out(int plane, int ep, rsf_cell item, longint now);
    rsf_hdr_t h = rsf_decode_hdr(item.hdr);
    trace("out", plane, item, now);
    if (endpoint_in_reset[ep]) return;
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
      model.cell_lost(h.src, h.dst, h.cls, item.pkt_no, $sformatf("%s on plane %0d", why, plane));
  endfunction

  // Packets still pending at the end
  function void check_end();
    foreach (model.pending[f]) begin
      foreach (model.pending[f][i]) begin
        rsf_packet p = model.pending[f][i];
        if (p.may_lose || p.must_lose) lost_count++;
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
    group_mask[RSF_DROP_RSM_GAP] = 1;
    group_mask[RSF_DROP_RSM_NO_SOP] = 1;
    group_mask[RSF_DROP_RSM_LENGTH] = 1;
    for (int r = 0; r < RSF_NUM_DROPS; r++) begin
      // Close pairs of control cells may be judged in either order, but a swap
      // moves the count by one at a time, so the allowance stays small.
      int margin = r == RSF_DROP_CTL_STALE ?
          ((model.ctl_stale_margin[ep] < 2 + model.exp_drop[ep][r] / 20) ?
           model.ctl_stale_margin[ep] : 2 + model.exp_drop[ep][r] / 20) : 0;
      int distance = counts[r] - model.exp_drop[ep][r];
      if (counts[r] != 0 || model.exp_drop[ep][r] != 0 || margin != 0)
        $display(
            "ep%0d drop counter %0d: %0d (model %0d%s%s)",
            ep,
            r,
            counts[r],
            model.exp_drop[ep][r],
            margin != 0 ? $sformatf(" +/- %0d", margin) : "",
            model.free_mask[ep][r] ? ", not predicted" : ""
        );
      if (model.free_mask[ep][r] || group_mask[r]) continue;
      if (distance > margin || distance < -margin || (counts[r] == 0 && model.exp_drop[ep][r] != 0))
        error($sformatf(
              "ep%0d: drop counter %0d reads %0d, model expects %0d +/- %0d",
              ep,
              r,
              counts[r],
              model.exp_drop[ep][r],
              margin
              ));
    end
    if ((model.free_mask[ep] & group_mask) == 0 && group != model.gap_group[ep])
      error($sformatf(
            "ep%0d: reassembly gap, no-SOP and length drops total %0d, model expects %0d",
            ep,
            group,
            model.gap_group[ep]
            ));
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
