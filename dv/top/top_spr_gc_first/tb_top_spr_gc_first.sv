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
  localparam int MIN_CASES = 1;

  // Control cells from one peer that finish within 72 cycles may be judged in either order, so a
  // limit counts as held by the source that long after it left the plane. Plane latencies of 20
  // to 40 cycles cannot swap two control cells, which leave the destination 32 or more cycles
  // apart.
  localparam int CTL_SKEW = 72;

  // A packet is taken as queued this many cycles after its last beat was accepted
  localparam int APPEND_LAT = 16;

  // The limits the source holds now are frozen on the planes until release, while the
  // destination goes on granting and talking to the source
  task automatic freeze_grants(bit [RSF_NUM_CLASSES-1:0] mask);
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      int flow = rsf_flow(SOURCE, DEST, c);
      if (!mask[c]) continue;
      for (int p = 0; p < TB_NUM_PLANES; p++)
      tb_top.h.plane[p].grant_freeze[DEST][SOURCE][c] = tb_top.h.model.limit[flow];
    end
  endtask

  task automatic release_grants();
    for (int c = 0; c < RSF_NUM_CLASSES; c++)
    for (int p = 0; p < TB_NUM_PLANES; p++) tb_top.h.plane[p].grant_freeze[DEST][SOURCE][c] = -1;
  endtask

  // Newest limit the destination has sent for a class, whatever the planes made of it
  function automatic int granted(int cls);
    int value = -1;
    for (int p = 0; p < TB_NUM_PLANES; p++) begin
      int real_limit = tb_top.h.plane[p].grant_real[DEST][SOURCE][cls];
      if (real_limit >= 0 && (value < 0 || rsf_seq_diff(real_limit, value) < RSF_SEQ_HALF))
        value = real_limit;
    end
    return value;
  endfunction

  // One case: 12 packets in each class of gc_mask and be_mask, BE queued first, with no new
  // credit reaching the source until the host is done. Every cycle we follow the cells that left
  // per flow and the limit the source holds. Packets are charged in the order they leave, each
  // once its credit has reached the source, so when a packet leaves, the source held every
  // limit that left the plane CTL_SKEW cycles before the latest credit time so far, and the
  // limit that charged the last packet of each class. A BE packet that leaves while such a limit
  // covers the next packet of a GC class, queued by then, is a fault.
  task automatic run_case(string name, bit [RSF_NUM_CLASSES-1:0] gc_mask,
                          bit [RSF_NUM_CLASSES-1:0] be_mask);
    rsf_packet packets[RSF_NUM_CLASSES][PACKETS];
    int prefix[RSF_NUM_CLASSES][PACKETS+1];
    int start_seq[RSF_NUM_CLASSES];
    int started[RSF_NUM_CLASSES];
    int credit_now[RSF_NUM_CLASSES];
    longint covered_since[RSF_NUM_CLASSES][PACKETS];
    int charged_credit[RSF_NUM_CLASSES];
    int skew_credit[RSF_NUM_CLASSES];
    longint history_time[RSF_NUM_CLASSES][$];
    int history_credit[RSF_NUM_CLASSES][$];
    longint earliest;
    string order;
    int cases;
    int violations;
    int be_before_last_gc;
    int unstarted;
    longint release_cycle;
    bit [RSF_NUM_CLASSES-1:0] used;

    // A window may still hold up to 64 cells of credit from the case before, and the freeze only
    // stops new grants, so the first packets can leave during the hold. Cells are therefore
    // counted from the flow's next sequence number on the links, which the source may not have
    // reported yet, and we follow the choices from the first packet queued.
    used = gc_mask | be_mask;
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      int flow = rsf_flow(SOURCE, DEST, c);
      if (used[c] && !tb_top.h.model.limit_valid[flow])
        tb_top.h.sb.error($sformatf("%s: flow %0d>%0d c%0d holds no limit", name, SOURCE, DEST, c));
      if (used[c] && !tb_top.h.model.req_seen[flow])
        tb_top.h.sb.error($sformatf("%s: no request of class %0d reached ep%0d", name, c, DEST));
      start_seq[c] = tb_top.h.model.seq_valid[flow] ? tb_top.h.model.seq_next[flow] :
          tb_top.h.model.last_req[flow].next_seq;
      prefix[c][0] = 0;
      started[c] = 0;
      charged_credit[c] = -1;
      skew_credit[c] = -1;
      for (int k = 0; k < PACKETS; k++) covered_since[c][k] = -1;
    end
    order = "";
    cases = 0;
    violations = 0;
    earliest = -1;
    release_cycle = -1;

    freeze_grants(used);
    tb_top.h.wait_cycles(2);
    for (int c = 0; c < RSF_NUM_CLASSES; c++)
    if (be_mask[c])
      for (int k = 0; k < PACKETS; k++) begin
        packets[c][k] = tb_top.h.drv[SOURCE].send(DEST, c, $urandom_range(MAX_BYTES, MIN_BYTES));
        prefix[c][k+1] = prefix[c][k] + packets[c][k].num_cells();
      end
    for (int c = 0; c < RSF_NUM_CLASSES; c++)
    if (gc_mask[c])
      for (int k = 0; k < PACKETS; k++) begin
        packets[c][k] = tb_top.h.drv[SOURCE].send(DEST, c, $urandom_range(MAX_BYTES, MIN_BYTES));
        prefix[c][k+1] = prefix[c][k] + packets[c][k].num_cells();
      end

    fork
      // hold and release
      begin
        while (!tb_top.h.drv[SOURCE].idle()) tb_top.h.wait_cycles(16);
        tb_top.h.wait_cycles(HOLD_SETTLE);

        // The destination learns the whole backlog from a refresh and fills every window
        begin
          longint start = tb_top.h.cycle;
          bit waiting;
          do begin
            waiting = 0;
            for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
              int flow = rsf_flow(SOURCE, DEST, c);
              if (used[c] && (granted(c) < 0 ||
                  rsf_seq_diff(granted(c), tb_top.h.model.last_req[flow].next_seq) < RSF_WINDOW))
                waiting = 1;
            end
            if (waiting) tb_top.h.wait_cycles(16);
          end while (waiting && tb_top.h.cycle - start < 2 * tb_top.h.cfg.refresh);
        end

        for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
          int flow = rsf_flow(SOURCE, DEST, c);
          if (!used[c]) continue;
          $display("%s: class %0d granted up to %0d cells ahead while frozen, %0d packets left on older credit",
                   name, c, granted(c) < 0 ? -1 :
                   rsf_seq_diff(granted(c), tb_top.h.model.last_req[flow].next_seq), started[c]);
        end
        release_cycle = tb_top.h.cycle;
        release_grants();
        $display("%s: %0d packets per class queued, grants released at cycle %0d", name, PACKETS,
                 release_cycle);
      end

      // every choice from the first packet on
      begin
        do begin
          tb_top.h.wait_cycles(1);

          // credit of every class as the planes deliver it, and when each packet became covered
          for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
            int flow = rsf_flow(SOURCE, DEST, c);
            if (!used[c]) continue;
            credit_now[c] = tb_top.h.model.limit_valid[flow] ?
                rsf_seq_diff(tb_top.h.model.limit[flow], start_seq[c]) : 0;
            if (credit_now[c] >= RSF_SEQ_HALF) credit_now[c] = 0;
            if (history_credit[c].size() == 0 || history_credit[c][$] != credit_now[c]) begin
              history_time[c].push_back(tb_top.h.cycle);
              history_credit[c].push_back(credit_now[c]);
            end
            for (int k = started[c]; k < PACKETS; k++)
            if (credit_now[c] >= prefix[c][k+1] && covered_since[c][k] < 0)
              covered_since[c][k] = tb_top.h.cycle;
          end

          // packets whose first cell has reached a plane
          for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
            int flow = rsf_flow(SOURCE, DEST, c);
            int sent;
            if (!used[c] || !tb_top.h.model.seq_valid[flow]) continue;
            sent = rsf_seq_diff(tb_top.h.model.seq_next[flow], start_seq[c]);
            if (sent >= RSF_SEQ_HALF) sent = 0;
            while (started[c] < PACKETS && sent > prefix[c][started[c]]) begin
              int k = started[c];
              int rival = -1;
              if (covered_since[c][k] < 0) begin
                tb_top.h.sb.error($sformatf(
                                  "%s: c%0d packet %0d left with no limit seen to cover it", name, c, k));
                covered_since[c][k] = tb_top.h.cycle;
              end
              if (covered_since[c][k] > earliest) earliest = covered_since[c][k];
              charged_credit[c] = -1;
              foreach (history_time[c][i])
              if (history_time[c][i] <= covered_since[c][k]) charged_credit[c] = history_credit[c][i];
              for (int g = 0; g < RSF_NUM_CLASSES; g++) begin
                skew_credit[g] = -1;
                foreach (history_time[g][i])
                if (history_time[g][i] <= earliest - CTL_SKEW) skew_credit[g] = history_credit[g][i];
              end

              order = {order, $sformatf("%0d", c)};
              for (int g = 0; g < RSF_NUM_CLASSES; g++) begin
                int known;
                rsf_packet waiting;
                if (!gc_mask[g] || started[g] >= PACKETS || rival >= 0) continue;
                waiting = packets[g][started[g]];
                if (waiting.accept_time == 0 || waiting.accept_time + APPEND_LAT > earliest) continue;
                known = charged_credit[g] > skew_credit[g] ? charged_credit[g] : skew_credit[g];
                if (known >= prefix[g][started[g]+1]) rival = g;
              end
              if (rival >= 0) begin
                cases++;
                if (be_mask[c]) begin
                  violations++;
                  tb_top.h.sb.error($sformatf(
                      "%s: cycle %0d, BE packet %0d of class %0d left while GC packet %0d of class %0d was covered by credit the source held since cycle %0d or earlier",
                      name, tb_top.h.cycle, k, c, started[rival], rival, earliest));
                end
              end
              started[c]++;
            end
          end

          unstarted = 0;
          for (int c = 0; c < RSF_NUM_CLASSES; c++) if (used[c] && started[c] < PACKETS) unstarted++;
        end while (unstarted != 0 && (release_cycle < 0 || tb_top.h.cycle - release_cycle < 100_000));
      end
    join

    be_before_last_gc = 0;
    begin
      int last_gc = -1;
      for (int i = 0; i < order.len(); i++) if (gc_mask[int'(order[i]) - 48]) last_gc = i;
      for (int i = 0; i < last_gc; i++) if (be_mask[int'(order[i]) - 48]) be_before_last_gc++;
    end
    $display("%s: classes left in the order %s, %0d BE packets before the last GC packet", name,
             order, be_before_last_gc);
    $display("%s: %0d choices with a covered GC packet, %0d of them BE", name, cases, violations);
    if (unstarted != 0) tb_top.h.sb.error($sformatf("%s: not every packet left", name));
    if (cases < MIN_CASES)
      tb_top.h.sb.error($sformatf("%s: only %0d choices met a covered GC packet, the test needs %0d",
                                  name, cases, MIN_CASES));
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
