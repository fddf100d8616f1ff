// GC VOQs with a packet they can send go before BE VOQs toward the same destination

module tb_top_gc_before_be;
  import rsf_tb_pkg::*;

  localparam int SOURCE = 0;
  localparam int DEST = 1;
  localparam int PACKETS = 12;
  localparam int MIN_LEN = 513;
  localparam int MAX_LEN = 2048;
  localparam int VOQ_CAP = 1024;
  localparam int PLANE_LATENCY = 40;
  localparam int MIN_CASES = 1;
  localparam int MAX_REPORTS = 5;

  // Limits are logged when their control cell leaves the plane, ahead of the source. Control
  // cells from one peer that finish within 72 cycles may be judged in either order, so a limit
  // only counts as known at the source that long after it left the plane, unless a packet of
  // the same class was already charged on it. The planes have one fixed latency, so that
  // control cells leave them in the order the destination sent them.
  localparam int CTL_SKEW = 72;

  // A packet is taken as queued this many cycles after its last beat was accepted
  localparam int APPEND_LAT = 16;

  typedef struct {
    longint start;
    int cls;
    int pkt_no;
    int seq;
    int cells;
    longint accepted;
  } sop_t;

  sop_t sops[$];
  longint limit_time[RSF_NUM_CLASSES][$];
  int limit_value[RSF_NUM_CLASSES][$];
  bit recording;

  // SOP cells toward the destination and every change of the limit the source has received
  task automatic record();
    rsf_cell cells[$];
    longint starts[$];
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      limit_time[c].delete();
      limit_value[c].delete();
    end
    sops.delete();
    tb_top.h.take_sent(SOURCE, cells, starts);
    while (recording) begin
      tb_top.h.wait_cycles(1);
      for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
        int flow = rsf_flow(SOURCE, DEST, c);
        if (!tb_top.h.model.limit_valid[flow]) continue;
        if (limit_value[c].size() != 0 && limit_value[c][$] == tb_top.h.model.limit[flow]) continue;
        limit_time[c].push_back(tb_top.h.cycle);
        limit_value[c].push_back(tb_top.h.model.limit[flow]);
      end
      tb_top.h.take_sent(SOURCE, cells, starts);
      foreach (cells[i]) begin
        rsf_hdr_t h = rsf_decode_hdr(cells[i].hdr);
        int src, dst, cls, pkt_no, len, cell_no;
        sop_t s;
        rsf_packet p;
        if (h.kind != RSF_KIND_CREDIT || h.dst != DEST || !h.sop) continue;
        if (!rsf_parse_tag(cells[i].payload, src, dst, cls, pkt_no, len, cell_no)) continue;
        p = tb_top.h.model.find_pending(SOURCE, DEST, h.cls, pkt_no);
        s.start = starts[i];
        s.cls = h.cls;
        s.pkt_no = pkt_no;
        s.seq = h.seq;
        s.cells = (len + RSF_CELL_BYTES - 1) / RSF_CELL_BYTES;
        s.accepted = p == null ? -1 : p.accept_time;
        sops.push_back(s);
      end
    end
  endtask

  function automatic bit covers(int limit, int seq, int cells);
    int credit = rsf_seq_diff(limit, seq);
    return limit >= 0 && credit >= cells && credit < RSF_SEQ_HALF;
  endfunction

  // The limit of class cls at the plane output in cycle t, -1 before its first grant
  function automatic int limit_at(int cls, longint t);
    int value = -1;
    foreach (limit_time[cls][i]) if (limit_time[cls][i] <= t) value = limit_value[cls][i];
    return value;
  endfunction

  // First cycle in which the logged limit covers the packet at position k
  function automatic longint cover_time(int k);
    int cls = sops[k].cls;
    foreach (limit_time[cls][i])
    if (covers(limit_value[cls][i], sops[k].seq, sops[k].cells)) return limit_time[cls][i];
    return -1;
  endfunction

  function automatic int next_of_class(int cls, int k);
    for (int i = k; i < sops.size(); i++) if (sops[i].cls == cls) return i;
    return -1;
  endfunction

  // Packets are charged in the order they go out, and each one only once its limit has reached
  // the source. So the packet at position k was charged after every packet before it had its
  // credit, and the source then held at least the limit of class c that charged the last
  // class-c packet ahead of k, and every limit that left the plane CTL_SKEW cycles before the
  // latest of those credits.
  function automatic int known_limit(int cls, int k, longint earliest);
    longint seen = earliest - CTL_SKEW;
    for (int j = 0; j < k; j++)
    if (sops[j].cls == cls && cover_time(j) > seen) seen = cover_time(j);
    return limit_at(cls, seen);
  endfunction

  // Least credit over the classes in mask that the newest held control cell carries
  function automatic int held_credit(bit [3:0] mask);
    rsf_cell newest = null;
    longint newest_start = -1;
    int least = RSF_WINDOW;
    for (int p = 0; p < TB_NUM_PLANES; p++)
    if (tb_top.h.plane[p].ctrl_held_last[DEST][SOURCE] != null &&
        tb_top.h.plane[p].ctrl_held_start[DEST][SOURCE] > newest_start) begin
      newest = tb_top.h.plane[p].ctrl_held_last[DEST][SOURCE];
      newest_start = tb_top.h.plane[p].ctrl_held_start[DEST][SOURCE];
    end
    if (newest == null) return 0;
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      rsf_ctl_lane_t lane = rsf_decode_lane(newest.payload, c);
      int credit;
      if (!mask[c]) continue;
      credit = lane.gnt_valid && !lane.gnt_resync ?
          rsf_seq_diff(lane.limit, tb_top.h.model.last_req[rsf_flow(SOURCE, DEST, c)].next_seq) : 0;
      if (credit >= RSF_SEQ_HALF) credit = 0;
      if (credit < least) least = credit;
    end
    return least;
  endfunction

  task automatic phase(string name, bit [3:0] gc_mask, bit [3:0] be_mask);
    string order = "";
    int cases = 0;
    int wrong = 0;
    int unknown = 0;
    int be_before_last_gc = 0;
    int last_gc = -1;
    longint earliest = -1;
    longint start;
    longint released;
    int held;

    // The destination's control cells are held back while the queues fill, best effort first
    tb_top.h.hold_ctrl(DEST, SOURCE);
    recording = 1;
    fork
      record();
    join_none
    for (int c = 0; c < RSF_NUM_CLASSES; c++)
    if (be_mask[c])
      for (int n = 0; n < PACKETS; n++)
      void'(tb_top.h.drv[SOURCE].send(DEST, c, $urandom_range(MAX_LEN, MIN_LEN)));
    for (int c = 0; c < RSF_NUM_CLASSES; c++)
    if (gc_mask[c])
      for (int n = 0; n < PACKETS; n++)
      void'(tb_top.h.drv[SOURCE].send(DEST, c, $urandom_range(MAX_LEN, MIN_LEN)));
    start = tb_top.h.cycle;
    while (!tb_top.h.drv[SOURCE].idle() && tb_top.h.cycle - start < 20_000) tb_top.h.wait_cycles(16);
    if (!tb_top.h.drv[SOURCE].idle()) tb_top.h.sb.error($sformatf("%s: the host could not queue its packets", name));

    // The destination learns the whole backlog from a refresh, and the window fills up to 64
    // cells ahead. One control cell then brings every grant it has made meanwhile. The wait is
    // capped so that the silence stays well short of four refresh periods, after which the
    // source may count the destination lost.
    start = tb_top.h.cycle;
    while (held_credit(gc_mask | be_mask) < RSF_WINDOW &&
           tb_top.h.cycle - start < tb_top.h.cfg.refresh + 512)
      tb_top.h.wait_cycles(16);
    released = tb_top.h.cycle;
    held = held_credit(gc_mask | be_mask);
    tb_top.h.release_ctrl(DEST, SOURCE);
    $display("%s: %0d packets queued, control cells released at cycle %0d with %0d cells of credit or more per class",
             name, PACKETS * ($countones(gc_mask) + $countones(be_mask)), released, held);

    tb_top.h.wait_quiescent(100_000, 0);
    recording = 0;
    tb_top.h.wait_cycles(2);

    for (int c = 0; c < RSF_NUM_CLASSES; c++)
    if (gc_mask[c] || be_mask[c])
      $display("%s: class %0d limit %0d at the source after the release", name, c,
               limit_at(c, released + 2 * CTL_SKEW));

    // Every choice made while a GC packet was known to be covered must be a GC packet
    foreach (sops[k]) begin
      int rival = -1;
      bit doubt = 0;
      longint credit_at = cover_time(k);
      order = {order, $sformatf("%0d", sops[k].cls)};
      if (gc_mask[sops[k].cls]) last_gc = k;
      if (credit_at < 0) begin
        tb_top.h.sb.error($sformatf("%s: c%0d packet %0d left with no limit seen to cover it", name,
                                    sops[k].cls, sops[k].pkt_no));
        continue;
      end
      if (credit_at > earliest) earliest = credit_at;
      for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
        int next;
        if (!gc_mask[c] || rival >= 0) continue;
        next = next_of_class(c, k);
        if (next < 0) continue;
        if (sops[next].accepted < 0 || sops[next].accepted + APPEND_LAT > earliest) doubt = 1;
        else if (covers(known_limit(c, k, earliest), sops[next].seq, sops[next].cells)) rival = next;
      end
      if (rival < 0) begin
        if (doubt) unknown++;
        continue;
      end
      cases++;
      if (!be_mask[sops[k].cls]) continue;
      wrong++;
      if (wrong <= MAX_REPORTS)
        tb_top.h.sb.error($sformatf(
            "%s: BE c%0d packet %0d started at cycle %0d, but GC c%0d packet %0d (%0d cells from seq %0d) was queued and covered by limit %0d, which the source held since cycle %0d or earlier",
            name, sops[k].cls, sops[k].pkt_no, sops[k].start, sops[rival].cls, sops[rival].pkt_no,
            sops[rival].cells, sops[rival].seq, known_limit(sops[rival].cls, k, earliest),
            earliest));
    end
    foreach (sops[k]) if (k < last_gc && be_mask[sops[k].cls]) be_before_last_gc++;
    $display("%s: classes in the order sent %s", name, order);
    $display("%s: %0d choices with a covered GC packet, %0d of them BE, %0d BE packets before the last GC one, %0d choices with a GC packet not yet queued",
             name, cases, wrong, be_before_last_gc, unknown);
    if (wrong > MAX_REPORTS)
      tb_top.h.sb.error($sformatf("%s: %0d BE packets in all went ahead of a covered GC packet", name, wrong));
    if (cases < MIN_CASES)
      tb_top.h.sb.error($sformatf("%s: only %0d choices met a covered GC packet, the test needs %0d",
                                  name, cases, MIN_CASES));
  endtask

  initial if (tb_top.h.selected("top_gc_before_be")) begin
    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 300_000;
    for (int p = 0; p < TB_NUM_PLANES; p++) begin
      tb_top.h.plane[p].lat_min = PLANE_LATENCY;
      tb_top.h.plane[p].lat_max = PLANE_LATENCY;
    end
    tb_top.h.bring_up();
    tb_top.h.write_reg(SOURCE, RSF_REG_VOQ_CAP, VOQ_CAP);
    for (int p = 0; p < TB_NUM_PLANES; p++) tb_top.h.plane[p].log_in[SOURCE] = 1;

    // default modes: classes 0 and 1 are GC, 2 and 3 BE
    phase("one GC and one BE class", 4'b0001, 4'b0100);
    phase("both GC and both BE classes", 4'b0011, 4'b1100);

    tb_top.h.wait_cycles(2 * tb_top.h.cfg.refresh + 512);
    tb_top.h.final_checks(1, 1);
    tb_top.h.finish("top_gc_before_be");
  end
endmodule
