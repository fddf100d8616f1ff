// Unit environment of rsf_rob: sender, credit windows, reassembly side and the reference model
class rob_env;
  virtual rob_if vif;
  string name;
  int cycle;
  int errors;

  // knobs
  int gap_timeout;
  int loss_pct;
  int dup_pct;
  int junk_pct;
  int rx_pct;
  int rel_ready_pct;
  int reorder;
  bit send_new;

  // cells, indexed by id
  int cell_win[$];
  int cell_seq[$];
  int cell_gen[$];
  bit cell_sop[$];
  bit cell_eop[$];
  int cell_size[$];

  // windows
  bit active[RSF_NUM_WIN];
  bit synced[RSF_NUM_WIN];
  int gen[RSF_NUM_WIN];
  int limit[RSF_NUM_WIN];
  int sender_next[RSF_NUM_WIN];
  int expected[RSF_NUM_WIN];
  int progress[RSF_NUM_WIN];
  int held[RSF_NUM_WIN][int];
  int out_cells[RSF_NUM_WIN];
  int flush_due[RSF_NUM_WIN];
  bit gap_pending[RSF_NUM_WIN];
  int freed_prev[RSF_NUM_WIN];
  int sync_at[RSF_NUM_WIN];
  int sync_seq[RSF_NUM_WIN];
  int src_hist[RSF_NUM_WIN][$];
  int released[RSF_NUM_WIN];
  int skips;

  // sender
  int tx[$];
  int dup_due[$];
  int dup_id[$];
  int cur;
  int wait_cycles;

  // reassembly side
  int addr_id[RSF_ROB_CELLS];
  int rel_q_id[$];
  int rel_q_win[$];
  int rd_state;
  int rd_id;
  int rd_addr;

  // sync pulse for the next edge
  int sync_win;
  int sync_to;

  int exp_drop[RSF_ROB_NDROP];
  int seen_drop[RSF_ROB_NDROP];

  logic [767:0] limit_bus;
  logic [767:0] src_bus;
  logic [63:0] synced_bus;

  function new(virtual rob_if bus, string test_name);
    vif = bus;
    name = test_name;
    cycle = 0;
    errors = 0;
    gap_timeout = 512;
    loss_pct = 0;
    dup_pct = 0;
    junk_pct = 0;
    rx_pct = 50;
    rel_ready_pct = 70;
    reorder = 1;
    send_new = 1;
    cur = -1;
    wait_cycles = 0;
    rd_state = 0;
    skips = 0;
    sync_win = -1;
    for (int w = 0; w < RSF_NUM_WIN; w++) begin
      active[w] = 0;
      synced[w] = 0;
      gen[w] = 0;
      limit[w] = 0;
      sender_next[w] = 0;
      expected[w] = 0;
      progress[w] = 0;
      out_cells[w] = 0;
      flush_due[w] = 0;
      gap_pending[w] = 0;
      freed_prev[w] = 0;
      sync_at[w] = -1000;
      sync_seq[w] = 0;
      released[w] = 0;
    end
    foreach (addr_id[a]) addr_id[a] = -1;
    for (int k = 0; k < RSF_ROB_NDROP; k++) begin
      exp_drop[k] = 0;
      seen_drop[k] = 0;
    end
  endfunction

  function void fail(string what);
    $display("%%Error: [%0d] %s: %s", cycle, name, what);
    errors++;
  endfunction

  function int dut_freed(int w);
    return int'(vif.rob_win_freed[RSF_SEQ_W*w+:RSF_SEQ_W]);
  endfunction

  function logic [RSF_CELL_BITS-1:0] payload(int id);
    logic [RSF_CELL_BITS-1:0] d;
    for (int k = 0; k < RSF_CELL_BITS / 32; k++) d[32*k+:32] = 32'(id) * 32'h9E37_79B9 + 32'(k * 7919);
    return d;
  endfunction

  function int new_cell(int w, int seq);
    int id = cell_win.size();
    cell_win.push_back(w);
    cell_seq.push_back(seq);
    cell_gen.push_back(gen[w]);
    cell_sop.push_back($urandom_range(3) == 0);
    cell_eop.push_back($urandom_range(3) == 0);
    cell_size.push_back(int'($urandom_range(63)));
    return id;
  endfunction

  // Sync of window w by the credit unit, applied at the next edge
  function void sync(int w, int seq);
    sync_win = w;
    sync_to = seq;
  endfunction

  function void open_window(int w, int seq);
    active[w] = 1;
    sync(w, seq);
  endfunction

  // ---------------------------------------------------------------------------

  function void observe();
    if (vif.rob_chk !== '0) fail($sformatf("rob_chk = %b with no fault injected", vif.rob_chk));
    for (int k = 0; k < RSF_ROB_NDROP; k++) if (vif.rob_drop_evt[k]) seen_drop[k]++;

    // freed never passes a held cell or the expected sequence
    for (int w = 0; w < RSF_NUM_WIN; w++) begin
      int f = dut_freed(w);
      if (!synced[w]) continue;
      if (cycle - sync_at[w] <= 3) begin
        freed_prev[w] = sync_seq[w];
        continue;
      end
      if (seq_dist(freed_prev[w], f) >= RSF_SEQ_HALF)
        fail($sformatf("window %0d freed moved back from %0d to %0d", w, freed_prev[w], f));
      freed_prev[w] = f;
      if (seq_dist(f, expected[w]) >= RSF_SEQ_HALF && held[w].size() != 0)
        fail($sformatf("window %0d freed %0d ahead of expected %0d", w, f, expected[w]));
      foreach (held[w][s])
        if (seq_dist(f, s) >= RSF_SEQ_HALF)
          fail($sformatf("window %0d freed %0d ahead of held cell %0d", w, f, s));
      if (seq_dist(f, limit[w]) > RSF_WINDOW)
        fail($sformatf("window %0d limit %0d more than a window past freed %0d", w, limit[w], f));
    end

    // read data
    if (rd_state == 2 && vif.rob_rd_valid) begin
      if (vif.rob_rd_data !== payload(rd_id))
        fail($sformatf("read of address %0d returned data of another cell than %0d/%0d", rd_addr,
                       cell_win[rd_id], cell_seq[rd_id]));
      if (vif.rob_rd_uncorr) fail("uncorrectable read with no fault injected");
      rd_state = 3;
    end
  endfunction

  // Release descriptor taken by the reassembly side
  function void take_release();
    int w = int'(vif.rob_rel_win);
    if (vif.rob_rel_sched) fail("scheduled release with no scheduled cell sent");
    if (vif.rob_rel_flush) begin
      if (flush_due[w] == 0) fail($sformatf("flush of window %0d without a sync", w));
      else flush_due[w]--;
      if (!vif.rob_rel_null) return;
    end
    if (flush_due[w] != 0) fail($sformatf("release on window %0d before its flush", w));
    if (vif.rob_rel_null) begin
      int target = -1;
      foreach (held[w][s]) if (target < 0 || seq_dist(expected[w], s) < seq_dist(expected[w], target)) target = s;
      check_skip(w);
      gap_pending[w] = 1;
      if (target >= 0) expected[w] = target;
      else if (src_hist[w].size() != 0) expected[w] = src_hist[w][0];
      return;
    end
    begin
      int id = -1;
      int best = -1;
      int addr = int'(vif.rob_rel_addr);
      foreach (held[w][s])
        if (cell_gen[held[w][s]] == gen[w] && (best < 0 || seq_dist(expected[w], s) < seq_dist(expected[w], best)))
          best = s;
      if (best < 0) begin
        fail($sformatf("release on window %0d with no cell held", w));
        return;
      end
      id = held[w][best];
      if (best != expected[w]) begin
        if (!gap_pending[w])
          fail($sformatf("window %0d released %0d after skipping from %0d without a gap mark", w, best,
                         expected[w]));
        check_skip(w);
      end
      if (vif.rob_rel_sop != cell_sop[id] || vif.rob_rel_eop != cell_eop[id]
          || int'(vif.rob_rel_size) != cell_size[id])
        fail($sformatf("window %0d cell %0d released with SOP %0d EOP %0d size %0d, header %0d %0d %0d", w,
                       best, vif.rob_rel_sop, vif.rob_rel_eop, vif.rob_rel_size, cell_sop[id], cell_eop[id],
                       cell_size[id]));
      gap_pending[w] = 0;
      held[w].delete(best);
      expected[w] = seq_add(best, 1);
      progress[w] = cycle;
      released[w]++;
      addr_id[addr] = id;
      out_cells[w]++;
      rel_q_id.push_back(id);
      rel_q_win.push_back(w);
    end
  endfunction

  function void check_skip(int w);
    skips++;
    if (cycle - progress[w] < gap_timeout - 8)
      fail($sformatf("window %0d skipped after %0d cycles, gap timeout %0d", w, cycle - progress[w],
                     gap_timeout));
    progress[w] = cycle;
  endfunction

  // Handshake of a received cell, the acceptance rule
  function void accept(int id);
    int w = cell_win[id];
    int s = cell_seq[id];
    if (!synced[w]) exp_drop[DROP_UNSYNCED]++;
    else if (cell_gen[id] != gen[w] && held[w].exists(s)) exp_drop[DROP_DUPLICATE]++;
    else if (seq_dist(expected[w], s) >= seq_dist(expected[w], limit[w])
             || seq_dist(dut_freed(w), s) >= RSF_WINDOW) exp_drop[DROP_WINDOW]++;
    else if (held[w].exists(s)) exp_drop[DROP_DUPLICATE]++;
    else begin
      held[w][s] = id;
      if (held[w].size() == 1 && s != expected[w] && cycle - progress[w] > gap_timeout)
        progress[w] = cycle - gap_timeout + 8;
    end
  endfunction

  // ---------------------------------------------------------------------------

  function void drive();
    // sync applied at this edge
    vif.crd_win_sync_valid = 0;
    if (sync_win >= 0) begin
      int w = sync_win;
      vif.crd_win_sync_valid = 1;
      vif.crd_win_sync_win = RSF_WIN_W'(w);
      vif.crd_win_sync_seq = RSF_SEQ_W'(sync_to);
      exp_drop[DROP_RESYNC] += held[w].size();
      held[w].delete();
      flush_due[w]++;
      gen[w]++;
      synced[w] = 1;
      expected[w] = sync_to;
      limit[w] = seq_add(sync_to, RSF_WINDOW - 16);
      sender_next[w] = sync_to;
      progress[w] = cycle;
      sync_at[w] = cycle;
      sync_seq[w] = sync_to;
      gap_pending[w] = 0;
      src_hist[w].delete();
      for (int k = tx.size() - 1; k >= 0; k--) if (cell_win[tx[k]] == w) tx.delete(k);
      sync_win = -1;
    end

    // credit unit grants up to the window
    for (int w = 0; w < RSF_NUM_WIN; w++) begin
      if (synced[w] && cycle - sync_at[w] > 3 && cycle % 16 == w % 16) begin
        int top = seq_add(dut_freed(w), RSF_WINDOW - int'($urandom_range(8)));
        if (seq_dist(limit[w], top) < RSF_SEQ_HALF) limit[w] = top;
      end
      src_hist[w].push_back(sender_next[w]);
      if (src_hist[w].size() > 100) void'(src_hist[w].pop_front());
      limit_bus[RSF_SEQ_W*w+:RSF_SEQ_W] = RSF_SEQ_W'(limit[w]);
      src_bus[RSF_SEQ_W*w+:RSF_SEQ_W] = RSF_SEQ_W'(src_hist[w][0]);
      synced_bus[w] = synced[w];
    end

    // sender
    if (send_new)
      for (int w = 0; w < RSF_NUM_WIN; w++)
        if (active[w] && synced[w] && seq_dist(sender_next[w], limit[w]) < RSF_SEQ_HALF
            && sender_next[w] != limit[w] && tx.size() < 24 && $urandom_range(7) == 0) begin
          int id = new_cell(w, sender_next[w]);
          sender_next[w] = seq_add(sender_next[w], 1);
          if ($urandom_range(99) < loss_pct) continue;
          if (reorder != 0 && tx.size() != 0) tx.insert(tx.size() - int'($urandom_range(tx.size() < 6 ? tx.size() : 6)), id);
          else tx.push_back(id);
          if ($urandom_range(99) < dup_pct) begin
            dup_due.push_back(cycle + rand_range(30, 300));
            dup_id.push_back(id);
          end
        end
    for (int k = dup_due.size() - 1; k >= 0; k--)
      if (dup_due[k] <= cycle) begin
        int id = new_cell(cell_win[dup_id[k]], cell_seq[dup_id[k]]);
        cell_gen[id] = cell_gen[dup_id[k]];
        tx.push_back(id);
        dup_due.delete(k);
        dup_id.delete(k);
      end
    if (junk_pct != 0 && $urandom_range(999) < junk_pct) begin
      int w = int'($urandom_range(RSF_NUM_WIN - 1));
      tx.push_back(new_cell(w, seq_add(limit[w], rand_range(1, 1000))));
    end

    // receive handshake
    if (cur >= 0) begin
      wait_cycles++;
      if (wait_cycles == 64) fail("received cell waited 64 cycles for rob_rx_ready");
    end
    if (cur < 0 && tx.size() != 0 && $urandom_range(99) < rx_pct) cur = tx.pop_front();
    vif.spr_rx_valid = cur >= 0;
    if (cur >= 0) begin
      logic [63:0] hdr = '0;
      hdr[RSF_HDR_SRC_HI:RSF_HDR_SRC_LO] = RSF_EP_W'(cell_win[cur] / RSF_NUM_CLASSES);
      hdr[RSF_HDR_CLASS_HI:RSF_HDR_CLASS_LO] = RSF_CLASS_W'(cell_win[cur] % RSF_NUM_CLASSES);
      hdr[RSF_HDR_KIND_HI:RSF_HDR_KIND_LO] = RSF_KIND_CREDIT;
      hdr[RSF_HDR_SEQ_HI:RSF_HDR_SEQ_LO] = RSF_SEQ_W'(cell_seq[cur]);
      hdr[RSF_HDR_SOP] = cell_sop[cur];
      hdr[RSF_HDR_EOP] = cell_eop[cur];
      hdr[RSF_HDR_SIZE_HI:RSF_HDR_SIZE_LO] = RSF_SIZE_W'(cell_size[cur]);
      vif.spr_rx_hdr = hdr;
      vif.spr_rx_data = payload(cur);
      vif.spr_rx_plane = RSF_PLANE_W'(cell_seq[cur] % RSF_NUM_PLANES);
    end

    // release descriptors
    vif.rsm_rel_ready = $urandom_range(99) < rel_ready_pct;

    // reads and frees, one cell at a time
    vif.rsm_free_valid = 0;
    if (rd_state == 3) begin
      vif.rsm_free_valid = 1;
      vif.rsm_free_addr = RSF_ROB_AW'(rd_addr);
      vif.rsm_free_win = RSF_WIN_W'(cell_win[rd_id]);
      if (cell_gen[rd_id] == gen[cell_win[rd_id]]) out_cells[cell_win[rd_id]]--;
      rd_state = 0;
    end else if (rd_state == 0 && rel_q_id.size() != 0 && $urandom_range(3) != 0) begin
      int id = rel_q_id.pop_front();
      void'(rel_q_win.pop_front());
      rd_id = id;
      foreach (addr_id[a])
        if (addr_id[a] == id) begin
          rd_addr = a;
          addr_id[a] = -1;
        end
      rd_state = 1;
    end
    vif.rsm_rd_valid = rd_state == 1;
    vif.rsm_rd_addr = RSF_ROB_AW'(rd_addr);

    vif.crd_win_limit = limit_bus;
    vif.crd_win_src_next = src_bus;
    vif.crd_win_synced = synced_bus;
    vif.cal_time = vif.cal_time + 1;
    vif.sm_tv_req = (cycle % 512) == 200;
  endfunction

  task reset_and_enable();
    vif.rst_n = 0;
    vif.csr_enable = 0;
    vif.csr_gap_timeout = RSF_TMO_W'(gap_timeout);
    vif.csr_sched_part = 9'd128;
    vif.csr_delay = 13'd1024;
    vif.cal_time = '0;
    vif.cal_locked = 1;
    vif.spr_rx_valid = 0;
    vif.spr_rx_plane = '0;
    vif.spr_rx_hdr = '0;
    vif.spr_rx_data = '0;
    vif.crd_win_limit = '0;
    vif.crd_win_synced = '0;
    vif.crd_win_src_next = '0;
    vif.crd_win_sync_valid = 0;
    vif.crd_win_sync_win = '0;
    vif.crd_win_sync_seq = '0;
    vif.rsm_rel_ready = 0;
    vif.rsm_rd_valid = 0;
    vif.rsm_rd_addr = '0;
    vif.rsm_free_valid = 0;
    vif.rsm_free_addr = '0;
    vif.rsm_free_win = '0;
    vif.sm_kill = 0;
    vif.sm_latent = 0;
    vif.sm_tv_req = 0;
    limit_bus = '0;
    src_bus = '0;
    synced_bus = '0;
    repeat (5) @(negedge vif.clk);
    vif.rst_n = 1;
    repeat (5) @(negedge vif.clk);
    vif.csr_enable = 1;
    repeat (5) @(negedge vif.clk);
  endtask

  // Handshakes that complete at the coming edge, sampled once the inputs have settled
  function void handshakes();
    if (cur >= 0 && vif.rob_rx_ready) begin
      accept(cur);
      cur = -1;
      wait_cycles = 0;
    end
    if (vif.rob_rel_valid && vif.rsm_rel_ready) take_release();
    if (rd_state == 1 && vif.rob_rd_ready) rd_state = 2;
  endfunction

  task run(int cycles);
    repeat (cycles) begin
      @(negedge vif.clk);
      cycle++;
      observe();
      drive();
      #1;
      handshakes();
    end
  endtask

  // Stop sending and let every window drain, gap skips included
  task drain();
    send_new = 0;
    run(3 * gap_timeout + 2000);
  endtask

  function void finish();
    string names[4] = '{"unsynced", "window", "duplicate", "resync"};
    int total = 0;
    for (int w = 0; w < RSF_NUM_WIN; w++) begin
      total += released[w];
      if (!send_new && synced[w] && held[w].size() != 0)
        fail($sformatf("window %0d still holds %0d cells after draining", w, held[w].size()));
      if (!send_new && synced[w] && dut_freed(w) != expected[w] && rel_q_id.size() == 0 && rd_state == 0)
        fail($sformatf("window %0d freed %0d, expected %0d after draining", w, dut_freed(w), expected[w]));
    end
    if (seen_drop[DROP_UNSYNCED] != exp_drop[DROP_UNSYNCED])
      fail($sformatf("unsynced drops %0d, expected %0d", seen_drop[DROP_UNSYNCED], exp_drop[DROP_UNSYNCED]));
    if (seen_drop[DROP_WINDOW] + seen_drop[DROP_DUPLICATE] != exp_drop[DROP_WINDOW] + exp_drop[DROP_DUPLICATE])
      fail($sformatf("window and duplicate drops %0d + %0d, expected %0d + %0d", seen_drop[DROP_WINDOW],
                     seen_drop[DROP_DUPLICATE], exp_drop[DROP_WINDOW], exp_drop[DROP_DUPLICATE]));
    if (seen_drop[DROP_RESYNC] != exp_drop[DROP_RESYNC])
      fail($sformatf("resync drops %0d, expected %0d", seen_drop[DROP_RESYNC], exp_drop[DROP_RESYNC]));
    for (int w = 0; w < RSF_NUM_WIN; w++)
      if (flush_due[w] != 0) fail($sformatf("window %0d never flushed after its sync", w));
    for (int k = 4; k < RSF_ROB_NDROP; k++)
      if (seen_drop[k] != 0) fail($sformatf("drop bit %0d counted %0d with no scheduled cell", k, seen_drop[k]));
    $display("%s: %0d cells released, %0d gap skips, drops seen %0d/%0d/%0d/%0d expected %0d/%0d/%0d/%0d (%s, %s, %s, %s)",
             name, total, skips, seen_drop[0], seen_drop[1], seen_drop[2], seen_drop[3], exp_drop[0],
             exp_drop[1], exp_drop[2], exp_drop[3], names[0], names[1], names[2], names[3]);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
  endfunction
endclass
