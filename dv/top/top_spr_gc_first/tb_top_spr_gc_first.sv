// GC packets of one destination leave before its BE packets while a GC VOQ has credit

module tb_top_spr_gc_first;
  import rsf_tb_pkg::*;

  localparam int SOURCE = 0;
  localparam int DEST = 1;
  localparam int PACKETS = 12;
  localparam int MIN_BYTES = 513;
  localparam int MAX_BYTES = 2048;
  localparam int VOQ_CAP = 1024;
  localparam int HOLD_SETTLE = 1024;

  // A BE packet is charged at most one packet ahead of its first cell. 32 cells at one
  // cell per 4.5 cycles, with control cells in one slot of eight, take about 165 cycles,
  // and the go loop and the grant's way into the source add well under 100.
  localparam int LEAD = 320;

  bit holding;
  bit [RSF_NUM_CLASSES-1:0] held_mask;
  rsf_fault_rule holds[RSF_NUM_CLASSES];

  // Every control cell from the destination that carries a new grant for a held class is
  // dropped, so the source sees no grant until the hold ends
  function automatic void arm(int cls);
    holds[cls] = new;
    holds[cls].kind = FAULT_NEW_GRANT;
    holds[cls].action = FAULT_DROP;
    holds[cls].src = DEST;
    holds[cls].dst = SOURCE;
    holds[cls].cls = cls;
    tb_top.h.model.add_rule(holds[cls]);
  endfunction

  initial if (tb_top.h.selected("top_spr_gc_first")) begin
    forever begin
      wait (holding);
      for (int c = 0; c < RSF_NUM_CLASSES; c++) if (held_mask[c]) arm(c);
      while (holding) begin
        tb_top.h.wait_cycles(1);
        for (int c = 0; c < RSF_NUM_CLASSES; c++) if (held_mask[c] && holds[c].fired) arm(c);
      end
      for (int c = 0; c < RSF_NUM_CLASSES; c++)
      if (held_mask[c] && !holds[c].fired) holds[c].after = 64'h7FFF_FFFF_FFFF_FFFF;
    end
  end

  // One case: 12 packets in each class of gc_mask and be_mask, BE queued first, all
  // held until the host is done, then released at once. Every cycle we follow the cells
  // that left per flow and the limit the source holds, and a BE packet whose first cell
  // leaves while a GC flow has held the credit for its next packet for LEAD cycles or
  // more is a fault.
  task automatic run_case(string name, bit [RSF_NUM_CLASSES-1:0] gc_mask,
                          bit [RSF_NUM_CLASSES-1:0] be_mask);
    int prefix[RSF_NUM_CLASSES][PACKETS+1];
    int start_seq[RSF_NUM_CLASSES];
    int started[RSF_NUM_CLASSES];
    int finished[RSF_NUM_CLASSES];
    longint covered_since[RSF_NUM_CLASSES][PACKETS];
    string order;
    int violations;
    int be_before_last_gc;
    int unstarted;
    longint armed;
    longint release_cycle;
    longint last_cell_at[RSF_NUM_CLASSES];
    longint gap_min;
    longint gap_max;
    int gaps;
    bit [RSF_NUM_CLASSES-1:0] used;

    used = gc_mask | be_mask;
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      int flow = rsf_flow(SOURCE, DEST, c);
      if (used[c] && !tb_top.h.model.limit_valid[flow])
        tb_top.h.sb.error($sformatf("%s: flow %0d>%0d c%0d holds no limit", name, SOURCE, DEST, c));
      prefix[c][0] = 0;
      started[c] = 0;
      finished[c] = 0;
      for (int k = 0; k < PACKETS; k++) covered_since[c][k] = -1;
    end

    held_mask = used;
    holding = 1;
    tb_top.h.wait_cycles(2);
    for (int c = 0; c < RSF_NUM_CLASSES; c++)
    if (be_mask[c])
      for (int k = 0; k < PACKETS; k++) begin
        rsf_packet p = tb_top.h.drv[SOURCE].send(DEST, c, $urandom_range(MAX_BYTES, MIN_BYTES));
        prefix[c][k+1] = prefix[c][k] + p.num_cells();
      end
    for (int c = 0; c < RSF_NUM_CLASSES; c++)
    if (gc_mask[c])
      for (int k = 0; k < PACKETS; k++) begin
        rsf_packet p = tb_top.h.drv[SOURCE].send(DEST, c, $urandom_range(MAX_BYTES, MIN_BYTES));
        prefix[c][k+1] = prefix[c][k] + p.num_cells();
      end
    while (!tb_top.h.drv[SOURCE].idle()) tb_top.h.wait_cycles(16);
    tb_top.h.wait_cycles(HOLD_SETTLE);

    // The requests have reached the destination, so they give the first sequence number
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      int flow = rsf_flow(SOURCE, DEST, c);
      if (!used[c]) continue;
      if (!tb_top.h.model.req_seen[flow])
        tb_top.h.sb.error($sformatf("%s: no request of class %0d reached ep%0d", name, c, DEST));
      start_seq[c] = tb_top.h.model.last_req[flow].next_seq;
      if (tb_top.h.model.seq_valid[flow] && tb_top.h.model.seq_next[flow] != start_seq[c])
        tb_top.h.sb.error($sformatf("%s: class %0d sent cells during the hold", name, c));
    end
    release_cycle = tb_top.h.cycle;
    holding = 0;
    $display("%s: %0d packets per class queued, grants released at cycle %0d", name, PACKETS,
             release_cycle);

    order = "";
    violations = 0;
    armed = 0;
    gaps = 0;
    gap_min = 0;
    gap_max = 0;
    do begin
      bit pending;
      tb_top.h.wait_cycles(1);

      // credit for the GC packets not started yet
      for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
        int flow = rsf_flow(SOURCE, DEST, c);
        int credit;
        if (!gc_mask[c]) continue;
        credit = tb_top.h.model.limit_valid[flow] ?
            rsf_seq_diff(tb_top.h.model.limit[flow], start_seq[c]) : 0;
        if (credit >= TB_SEQ_MOD / 2) credit = 0;
        for (int k = started[c]; k < PACKETS; k++)
        if (credit < prefix[c][k+1]) covered_since[c][k] = -1;
        else if (covered_since[c][k] < 0) covered_since[c][k] = tb_top.h.cycle;
      end

      // packets whose first cell has reached a plane
      for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
        int flow = rsf_flow(SOURCE, DEST, c);
        int sent;
        if (!used[c] || !tb_top.h.model.seq_valid[flow]) continue;
        sent = rsf_seq_diff(tb_top.h.model.seq_next[flow], start_seq[c]);
        while (started[c] < PACKETS && sent > prefix[c][started[c]]) begin
          // cycles from the last cell of a packet to the first of the next one of its VOQ
          if (order.len() != 0 && int'(order[order.len()-1]) - 48 == c) begin
            longint gap = tb_top.h.cycle - last_cell_at[c];
            if (gaps == 0 || gap < gap_min) gap_min = gap;
            if (gaps == 0 || gap > gap_max) gap_max = gap;
            gaps++;
          end
          order = {order, $sformatf("%0d", c)};
          if (be_mask[c])
            for (int g = 0; g < RSF_NUM_CLASSES; g++)
            if (gc_mask[g] && started[g] < PACKETS && covered_since[g][started[g]] >= 0 &&
                tb_top.h.cycle - covered_since[g][started[g]] >= LEAD) begin
              violations++;
              $display("%s: cycle %0d, BE packet %0d of class %0d left while GC packet %0d of class %0d had held its credit since cycle %0d",
                       name, tb_top.h.cycle, started[c], c, started[g], g,
                       covered_since[g][started[g]]);
            end
          started[c]++;
        end
        while (finished[c] < started[c] && sent >= prefix[c][finished[c]+1]) begin
          finished[c]++;
          last_cell_at[c] = tb_top.h.cycle;
        end
      end

      pending = 0;
      for (int g = 0; g < RSF_NUM_CLASSES; g++)
      if (gc_mask[g] && started[g] < PACKETS && covered_since[g][started[g]] >= 0 &&
          tb_top.h.cycle - covered_since[g][started[g]] >= LEAD)
        pending = 1;
      if (pending) armed++;

      unstarted = 0;
      for (int c = 0; c < RSF_NUM_CLASSES; c++) if (used[c] && started[c] < PACKETS) unstarted++;
    end while (unstarted != 0 && tb_top.h.cycle - release_cycle < 100_000);

    be_before_last_gc = 0;
    begin
      int last_gc = -1;
      for (int i = 0; i < order.len(); i++) if (gc_mask[int'(order[i]) - 48]) last_gc = i;
      for (int i = 0; i < last_gc; i++) if (be_mask[int'(order[i]) - 48]) be_before_last_gc++;
    end
    $display("%s: classes left in the order %s, %0d BE packets before the last GC packet", name,
             order, be_before_last_gc);
    $display("%s: %0d times a packet followed one of its own VOQ, %0d to %0d cycles from its last cell",
             name, gaps, gap_min, gap_max);
    $display("%s: %0d cycles in which a GC packet had held its credit for %0d cycles", name,
             armed, LEAD);
    if (unstarted != 0) tb_top.h.sb.error($sformatf("%s: not every packet left", name));
    if (armed == 0)
      tb_top.h.sb.error($sformatf("%s: no GC packet held its credit long enough to be judged", name));
    if (violations != 0)
      tb_top.h.sb.error($sformatf("%s: %0d BE packets left ahead of a GC packet with credit", name,
                                  violations));
    tb_top.h.wait_quiescent(100_000, 512);
  endtask

  initial if (tb_top.h.selected("top_spr_gc_first")) begin
    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 400_000;
    for (int p = 0; p < TB_NUM_PLANES; p++) begin
      tb_top.h.plane[p].lat_min = 20;
      tb_top.h.plane[p].lat_max = 40;
    end
    tb_top.h.bring_up();
    tb_top.h.write_reg(SOURCE, RSF_REG_VOQ_CAP, VOQ_CAP);

    // default modes: classes 0 and 1 are GC, 2 and 3 BE
    run_case("one GC and one BE class", 4'b0001, 4'b0100);
    run_case("both GC and both BE classes", 4'b0011, 4'b1100);

    tb_top.h.wait_quiescent(100_000, 2 * tb_top.h.cfg.refresh + 512);
    tb_top.h.final_checks(1, 1);
    tb_top.h.finish("top_spr_gc_first");
  end
endmodule
