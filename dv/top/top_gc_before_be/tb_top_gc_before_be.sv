// GC VOQs with a packet they can send go before BE VOQs toward the same destination

module tb_top_gc_before_be;
  import rsf_tb_pkg::*;

  localparam int SOURCE = 0;
  localparam int DEST = 1;
  localparam int PACKETS = 12;
  localparam int MIN_LEN = 513;
  localparam int MAX_LEN = 2048;
  localparam int VOQ_CAP = 1024;
  localparam int MIN_CASES = 6;

  // The next packet is charged while the one before it is sent, so its choice cannot come earlier
  // than CHOICE_LEAD cycles before that packet's first cell is on the wire. A grant takes at most
  // GRANT_LAT cycles from the plane output to the source's flow state.
  localparam int CHOICE_LEAD = 64;
  localparam int GRANT_LAT = 64;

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
        s.accepted = p == null ? 0 : p.accept_time;
        sops.push_back(s);
      end
    end
  endtask

  // The limit the source held at cycle t, -1 before its first grant
  function automatic int limit_at(int cls, longint t);
    int value = -1;
    foreach (limit_time[cls][i]) if (limit_time[cls][i] <= t) value = limit_value[cls][i];
    return value;
  endfunction

  // Index of the first packet of class cls sent at or after position k
  function automatic int next_of_class(int cls, int k);
    for (int i = k; i < sops.size(); i++) if (sops[i].cls == cls) return i;
    return -1;
  endfunction

  // A GC packet that could have been chosen instead of the one at position k
  function automatic int covered_gc(int k, bit [3:0] gc_mask, longint t);
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      int next;
      int limit;
      if (!gc_mask[c]) continue;
      next = next_of_class(c, k);
      if (next < 0 || sops[next].accepted == 0 || sops[next].accepted > t) continue;
      limit = limit_at(c, t - GRANT_LAT);
      if (limit < 0) continue;
      if (rsf_seq_diff(limit, sops[next].seq) >= sops[next].cells &&
          rsf_seq_diff(limit, sops[next].seq) < RSF_SEQ_HALF)
        return next;
    end
    return -1;
  endfunction

  task automatic phase(string name, bit [3:0] gc_mask, bit [3:0] be_mask);
    string order = "";
    int cases = 0;
    int wrong = 0;
    int be_before_last_gc = 0;
    int last_gc = -1;
    longint start;

    // The destination's grants are held back while the queues fill, best effort first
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
    $display("%s: %0d packets queued by cycle %0d, grants released", name,
             PACKETS * ($countones(gc_mask) + $countones(be_mask)), tb_top.h.cycle);
    tb_top.h.release_ctrl(DEST, SOURCE);

    tb_top.h.wait_quiescent(100_000, 0);
    recording = 0;
    tb_top.h.wait_cycles(2);

    // Every choice made while a GC packet was covered by credit must be a GC packet
    foreach (sops[k]) begin
      longint choice;
      int rival;
      order = {order, $sformatf("%0d", sops[k].cls)};
      if (gc_mask[sops[k].cls]) last_gc = k;
      if (k == 0) continue;
      choice = sops[k-1].start - CHOICE_LEAD;
      rival = covered_gc(k, gc_mask, choice);
      if (rival < 0) continue;
      cases++;
      if (!be_mask[sops[k].cls]) continue;
      wrong++;
      if (wrong <= 5)
        tb_top.h.sb.error($sformatf(
            "%s: BE c%0d packet %0d started at cycle %0d, but GC c%0d packet %0d (%0d cells from seq %0d) was queued and covered by limit %0d since before cycle %0d",
            name, sops[k].cls, sops[k].pkt_no, sops[k].start, sops[rival].cls, sops[rival].pkt_no,
            sops[rival].cells, sops[rival].seq, limit_at(sops[rival].cls, choice - GRANT_LAT),
            choice));
    end
    foreach (sops[k]) if (k < last_gc && be_mask[sops[k].cls]) be_before_last_gc++;
    $display("%s: classes in the order sent %s", name, order);
    $display("%s: %0d choices with a covered GC packet, %0d of them BE, %0d BE packets before the last GC one",
             name, cases, wrong, be_before_last_gc);
    if (wrong > 5) tb_top.h.sb.error($sformatf("%s: %0d BE packets in all went ahead of a covered GC packet", name, wrong));
    if (cases < MIN_CASES)
      tb_top.h.sb.error($sformatf("%s: only %0d choices met a covered GC packet, the test needs %0d",
                                  name, cases, MIN_CASES));
  endtask

  initial if (tb_top.h.selected("top_gc_before_be")) begin
    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 300_000;
    tb_top.h.bring_up();
    tb_top.h.write_reg(SOURCE, RSF_REG_VOQ_CAP, VOQ_CAP);
    for (int p = 0; p < TB_NUM_PLANES; p++) tb_top.h.plane[p].log_in[SOURCE] = 1;

    phase("one GC and one BE class", 4'b0001, 4'b0100);
    phase("both GC and both BE classes", 4'b0011, 4'b1100);

    tb_top.h.wait_cycles(2 * tb_top.h.cfg.refresh + 512);
    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_gc_before_be");
  end
endmodule
