// Unit environment of rsf_rob: planes, credit unit, reassembly side and the reference model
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
  int send_pct;
  int ctl_period;
  int sched_pct;
  bit reorder;
  int plane_gap;
  int delay;
  bit send_new;
  bit plane_stall[RSF_NUM_PLANES];
  bit plane_up[RSF_NUM_PLANES];
  bit plane_drop[RSF_NUM_PLANES];
  int plane_weight[RSF_NUM_PLANES];
  bit drop_next[RSF_NUM_PLANES];
  logic [3:0] tx_mask[RSF_NUM_EP];
  int peer_q[$];
  bit peer_restart_q[$];
  bit ctl_accepted;
  bit check_chk;
  int now;
  bit muted;

  // cells, indexed by id
  int cell_win[$];
  int cell_seq[$];
  int cell_gen[$];
  bit cell_sop[$];
  bit cell_eop[$];
  int cell_size[$];
  int cell_ts[$];
  bit cell_lost[$];
  bit cell_done[$];
  bit cell_sched[$];
  int cell_plane[$];

  // windows as the credit unit and the model see them
  bit active[RSF_NUM_WIN];
  bit synced[RSF_NUM_WIN];
  int gen[RSF_NUM_WIN];
  int limit[RSF_NUM_WIN];
  int limit_sent[RSF_NUM_WIN];
  int crd_freed[RSF_NUM_WIN];
  int src_next[RSF_NUM_WIN];
  int sender_next[RSF_NUM_WIN];
  int expected[RSF_NUM_WIN];
  int progress[RSF_NUM_WIN];
  int held[RSF_NUM_WIN][int];
  int old_held[RSF_NUM_WIN][int];
  int old_expected[RSF_NUM_WIN];
  int out_cells[RSF_NUM_WIN];
  int flush_due[RSF_NUM_WIN];
  bit gap_pending[RSF_NUM_WIN];
  int released[RSF_NUM_WIN];
  int skips;
  int plane_skips;
  int timeout_skips;
  int max_plane_skip_wait;
  int drain;
  int acks;

  // planes, a positive entry is a cell and a negative one a control stamp
  int plane_q[RSF_NUM_PLANES][$];
  int stamp_src[$];
  int stamp_ts[$];
  int stamp_upd[$];
  logic [3:0] stamp_mask[$];
  logic [3:0] stamp_up[$];

  // update of the credit unit due a cycle after its control cell's stamp
  bit upd_due;
  int upd_src;
  bit upd_restart;
  logic [3:0] upd_mask;

  // credit unit: pending window updates and syncs
  int upd_q[$];
  int sync_q_win[$];
  int sync_q_seq[$];
  int sync_out;
  int sync_sent_at;

  // sender state
  int cur;
  int cur_plane;
  int last_stamp;
  int plane_stamp_at[RSF_NUM_PLANES];
  bit rsm_hold;
  int wait_cycles;
  int dup_due[$];
  int dup_id[$];
  int sched_next[RSF_NUM_EP];

  // reassembly side
  int addr_id[RSF_ROB_CELLS];
  int rel_q_id[$];
  int rd_state;
  int rd_id;
  int rd_addr;
  int sched_due[$];
  int sched_id[$];
  int sched_seen;
  int sched_drops;

  int exp_drop[RSF_ROB_NDROP];
  int seen_drop[RSF_ROB_NDROP];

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
    send_pct = 12;
    ctl_period = 300;
    sched_pct = 0;
    reorder = 1;
    plane_gap = 8;
    delay = 400;
    send_new = 1;
    ctl_accepted = 0;
    upd_due = 0;
    check_chk = 1;
    cur = -1;
    wait_cycles = 0;
    rd_state = 0;
    skips = 0;
    plane_skips = 0;
    timeout_skips = 0;
    max_plane_skip_wait = 0;
    drain = 0;
    acks = 0;
    sync_out = -1;
    sched_seen = 0;
    sched_drops = 0;
    for (int p = 0; p < RSF_NUM_PLANES; p++) begin
      plane_stall[p] = 0;
      plane_up[p] = 1;
      plane_drop[p] = 0;
      plane_weight[p] = 1;
      drop_next[p] = 0;
    end
    foreach (tx_mask[e]) tx_mask[e] = 4'hF;
    for (int w = 0; w < RSF_NUM_WIN; w++) begin
      active[w] = 0;
      synced[w] = 0;
      gen[w] = 0;
      limit[w] = 0;
      limit_sent[w] = 0;
      crd_freed[w] = 0;
      src_next[w] = 0;
      sender_next[w] = 0;
      expected[w] = 0;
      progress[w] = 0;
      out_cells[w] = 0;
      flush_due[w] = 0;
      gap_pending[w] = 0;
      released[w] = 0;
    end
    foreach (sched_next[e]) sched_next[e] = 0;
    foreach (addr_id[a]) addr_id[a] = -1;
    for (int k = 0; k < RSF_ROB_NDROP; k++) begin
      exp_drop[k] = 0;
      seen_drop[k] = 0;
    end
  endfunction

  function void fail(string what);
    if (muted) return;
    $display("%%Error: [%0d] %s: %s", cycle, name, what);
    errors++;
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
    cell_ts.push_back(int'(vif.cal_time[23:0]));
    cell_lost.push_back(0);
    cell_done.push_back(0);
    cell_sched.push_back(0);
    cell_plane.push_back(-1);
    return id;
  endfunction

  // The cell goes on a plane that carries traffic, or is lost
  function void send_on_plane(int id, int plane);
    cell_plane[id] = plane;
    if (!plane_up[plane] || plane_drop[plane] || drop_next[plane]) begin
      cell_lost[id] = 1;
      if (!cell_sched[id]) drop_next[plane] = 0;
    end
    else plane_q[plane].push_back(id);
  endfunction

  function int pick_plane(int src = 0);
    int p;
    if (!reorder) return 0;
    repeat (16) begin
      p = int'($urandom_range(RSF_NUM_PLANES - 1));
      if (plane_up[p] && tx_mask[src][p]) return p;
    end
    return 0;
  endfunction

  // The source's transmit mask as a control cell from it announces it
  function void announce(int src, logic [3:0] mask);
    tx_mask[src] = mask;
    peer_q.push_back(src);
    peer_restart_q.push_back(0);
  endfunction

  // A restart announcement of the source, which stands for all planes
  function void announce_restart(int src);
    tx_mask[src] = 4'hF;
    peer_q.push_back(src);
    peer_restart_q.push_back(1);
  endfunction

  // A control stamp of the source queued on one plane, with a stamp of its own
  function void queue_stamp(int src, int plane, int ts);
    push_stamp(plane, src, ts, -1, 4'hF, 4'hF);
  endfunction

  // A control cell of the source that the credit unit accepts, queued on one
  // plane. Its update follows its stamp by a cycle, as at the top.
  function void queue_control(int src, int plane, bit restart, logic [3:0] mask = 4'hF, logic [3:0] up = 4'hF);
    tx_mask[src] = restart ? 4'hF : mask;
    push_stamp(plane, src, int'(vif.cal_time[23:0]), int'(restart), tx_mask[src], up);
  endfunction

  function void push_stamp(int plane, int src, int ts, int upd, logic [3:0] mask, logic [3:0] up);
    plane_q[plane].push_back(-1 - stamp_src.size());
    stamp_src.push_back(src);
    stamp_ts.push_back(ts & 24'hFF_FFFF);
    stamp_upd.push_back(upd);
    stamp_mask.push_back(mask);
    stamp_up.push_back(up);
  endfunction

  // Sync of window w by the credit unit, sent when no other is outstanding
  function void sync(int w, int seq);
    sync_q_win.push_back(w);
    sync_q_seq.push_back(seq);
  endfunction

  function void open_window(int w, int seq);
    active[w] = 1;
    sync(w, seq);
  endfunction

  function bit upd_pending(int w);
    foreach (upd_q[k]) if (upd_q[k] == w) return 1;
    return 0;
  endfunction

  function void grant(int w, int new_limit);
    limit[w] = new_limit;
    if (!upd_pending(w)) upd_q.push_back(w);
  endfunction

  // ---------------------------------------------------------------------------

  function void observe();
    if (check_chk && vif.rob_chk !== '0) fail($sformatf("rob_chk = %b with no fault injected", vif.rob_chk));
    for (int k = 0; k < RSF_ROB_NDROP; k++) seen_drop[k] += vif.rob_drop_evt[k] + vif.rob_drop_twice[k];

    // frees as the credit unit applies them
    if (vif.rob_free_valid) begin
      int w = int'(vif.rob_free_win);
      int f = int'(vif.rob_free_seq);
      if (int'(vif.rob_free_epoch) == (gen[w] & 7)) begin
        if (seq_dist(crd_freed[w], f) >= RSF_SEQ_HALF)
          fail($sformatf("window %0d freed moved back from %0d to %0d", w, crd_freed[w], f));
        foreach (held[w][s])
          if (seq_dist(f, s) >= RSF_SEQ_HALF) fail($sformatf("window %0d freed %0d ahead of held cell %0d", w, f, s));
        crd_freed[w] = f;
      end
    end

    if (vif.rob_sync_ack_valid) begin
      if (sync_out < 0 || int'(vif.rob_sync_ack_win) != sync_out)
        fail($sformatf("sync ack for window %0d, outstanding %0d", vif.rob_sync_ack_win, sync_out));
      sync_out = -1;
      acks++;
    end
    if (sync_out >= 0 && cycle - sync_sent_at > 400) fail($sformatf("no ack for the sync of window %0d", sync_out));

    // read data
    if (rd_state == 2 && vif.rob_rd_valid) begin
      if (vif.rob_rd_data !== payload(rd_id))
        fail($sformatf("read of address %0d returned data of another cell than %0d/%0d", rd_addr, cell_win[rd_id],
                       cell_seq[rd_id]));
      if (vif.rob_rd_uncorr) fail("uncorrectable read with no fault injected");
      rd_state = 3;
    end

    // Scheduled cells, exactly two cycles before their release time. The
    // timebase is driven at the falling edge, so the cycle's value is one more.
    now = (int'(vif.cal_time[23:0]) + 1) & 24'hFF_FFFF;
    if (vif.rob_sched_valid) begin
      int k;
      for (k = 0; k < sched_due.size(); k++) if (((sched_due[k] - now) & 24'hFF_FFFF) == 2) break;
      if (k == sched_due.size()) fail($sformatf("scheduled cell presented at time %0d with none due", now));
      else begin
        int id = sched_id[k];
        if (vif.rob_sched_data !== payload(id) || int'(vif.rob_sched_seq) != cell_seq[id]
            || int'({vif.rob_sched_src, vif.rob_sched_class}) != cell_win[id])
          fail($sformatf("scheduled cell %0d presented with wrong data or fields", id));
        sched_due.delete(k);
        sched_id.delete(k);
        sched_seen++;
      end
    end
    for (int k = sched_due.size() - 1; k >= 0; k--)
      if (((now - sched_due[k]) & 24'hFF_FFFF) < 24'h80_0000 && now != sched_due[k]) begin
        fail($sformatf("scheduled cell %0d never presented for time %0d", sched_id[k], sched_due[k]));
        sched_due.delete(k);
        sched_id.delete(k);
      end
  endfunction

  // A skip is legal when the skipped cells are lost, or after the gap timeout
  function void check_skip(int w, int from, int to);
    bit live = 0;
    skips++;
    for (int id = 0; id < cell_win.size(); id++)
      if (cell_win[id] == w && cell_gen[id] == gen[w] && !cell_lost[id] && !cell_done[id] && !cell_sched[id]
          && seq_dist(from, cell_seq[id]) < seq_dist(from, to))
        live = 1;
    if (live) begin
      timeout_skips++;
      if (cycle - progress[w] < gap_timeout - 8)
        fail($sformatf("window %0d skipped %0d..%0d with a cell still on a plane after %0d cycles", w, from, to,
                       cycle - progress[w]));
    end else if (cycle - progress[w] < gap_timeout - 8) begin
      plane_skips++;
      if (cycle - progress[w] > max_plane_skip_wait) max_plane_skip_wait = cycle - progress[w];
    end else timeout_skips++;
    progress[w] = cycle;
  endfunction

  // Release descriptor taken by the reassembly side
  function void take_release();
    int w = int'(vif.rob_rel_win);
    if (vif.rob_rel_flush) begin
      if (flush_due[w] == 0) fail($sformatf("flush of window %0d without a sync", w));
      else flush_due[w]--;
      if (int'(vif.rob_rel_epoch) != (gen[w] & 7)) fail($sformatf("flush of window %0d with an old epoch", w));
      return;
    end
    if (flush_due[w] != 0) begin
      // Releases decided before the sync took effect still come out, with
      // the old epoch, so those cells were not dropped by the flush.
      if (int'(vif.rob_rel_epoch) != ((gen[w] - 1) & 7))
        fail($sformatf("window %0d released with epoch %0d before its flush", w, vif.rob_rel_epoch));
      if (vif.rob_rel_null) begin
        int target = -1;
        foreach (old_held[w][s]) if (target < 0 || seq_dist(old_expected[w], s) < seq_dist(old_expected[w], target)) target = s;
        if (target >= 0) old_expected[w] = target;
      end else begin
        int best = -1;
        foreach (old_held[w][s]) if (best < 0 || seq_dist(old_expected[w], s) < seq_dist(old_expected[w], best)) best = s;
        if (best < 0) fail($sformatf("old-epoch release on window %0d with no cell held", w));
        else begin
          int id = old_held[w][best];
          old_held[w].delete(best);
          old_expected[w] = seq_add(best, 1);
          exp_drop[DROP_RESYNC]--;
          drain++;
          addr_id[int'(vif.rob_rel_addr)] = id;
          rel_q_id.push_back(id);
        end
      end
      return;
    end
    if (int'(vif.rob_rel_epoch) != (gen[w] & 7))
      fail($sformatf("window %0d released with epoch %0d, current %0d", w, vif.rob_rel_epoch, gen[w] & 7));
    if (vif.rob_rel_null) begin
      int target = -1;
      foreach (held[w][s]) if (target < 0 || seq_dist(expected[w], s) < seq_dist(expected[w], target)) target = s;
      if (target < 0) target = seq_add(expected[w], int'(vif.rob_rel_addr));
      check_skip(w, expected[w], target);
      gap_pending[w] = 1;
      expected[w] = target;
      return;
    end
    begin
      int id;
      int best = -1;
      int addr = int'(vif.rob_rel_addr);
      foreach (held[w][s]) if (best < 0 || seq_dist(expected[w], s) < seq_dist(expected[w], best)) best = s;
      if (best < 0) begin
        fail($sformatf("release on window %0d with no cell held", w));
        return;
      end
      id = held[w][best];
      if (best != expected[w]) begin
        if (!gap_pending[w])
          fail($sformatf("window %0d released %0d after skipping from %0d without a gap mark", w, best, expected[w]));
        check_skip(w, expected[w], best);
      end
      if (vif.rob_rel_sop != cell_sop[id] || vif.rob_rel_eop != cell_eop[id] || int'(vif.rob_rel_size) != cell_size[id])
        fail($sformatf("window %0d cell %0d released with SOP %0d EOP %0d size %0d, header %0d %0d %0d", w, best,
                       vif.rob_rel_sop, vif.rob_rel_eop, vif.rob_rel_size, cell_sop[id], cell_eop[id], cell_size[id]));
      gap_pending[w] = 0;
      held[w].delete(best);
      expected[w] = seq_add(best, 1);
      progress[w] = cycle;
      released[w]++;
      addr_id[addr] = id;
      out_cells[w]++;
      rel_q_id.push_back(id);
    end
  endfunction

  // Handshake of a received cell, the acceptance rule
  function void accept(int id);
    int w = cell_win[id];
    int s = cell_seq[id];
    cell_done[id] = 1;
    if (cell_sched[id]) begin
      sched_admit(id);
      return;
    end
    if (!synced[w]) exp_drop[DROP_UNSYNCED]++;
    else if (seq_dist(expected[w], s) >= seq_dist(expected[w], limit_sent[w])
             || seq_dist(crd_freed[w], s) >= RSF_WINDOW)
      exp_drop[DROP_WINDOW]++;
    else if (held[w].exists(s)) exp_drop[DROP_DUPLICATE]++;
    else begin
      held[w][s] = id;
      if (held[w].size() == 1 && s != expected[w] && cycle - progress[w] > gap_timeout)
        progress[w] = cycle - gap_timeout + 8;
    end
  endfunction

  // Scheduled admission: release time ahead by 8 to D + 64 cycles and after
  // every cell still queued for its plane. A change of D can break the order.
  function void sched_admit(int id);
    int rel = (cell_ts[id] + delay) & 24'hFF_FFFF;
    // rsf_rob asks for admission in the cycle after the handshake, and the
    // distance is checked a cycle later
    int ahead = (rel - int'(vif.cal_time[23:0]) - 2) & 24'hFF_FFFF;
    bit behind = 0;
    foreach (sched_id[k])
      if (cell_plane[sched_id[k]] == cell_plane[id] && ((sched_due[k] - rel) & 24'hFF_FFFF) < 24'h80_0000)
        behind = 1;
    if (ahead >= 8 && ahead <= delay + 64 && !behind) begin
      sched_due.push_back(rel);
      sched_id.push_back(id);
    end else sched_drops++;
  endfunction

  // ---------------------------------------------------------------------------

  function void drive();
    // sync toward rsf_rob, one outstanding
    vif.crd_sync_valid = 0;
    if (sync_out < 0 && sync_q_win.size() != 0) begin
      int w = sync_q_win.pop_front();
      int seq = sync_q_seq.pop_front();
      vif.crd_sync_valid = 1;
      vif.crd_sync_win = RSF_WIN_W'(w);
      vif.crd_sync_seq = RSF_SEQ_W'(seq);
      vif.crd_sync_epoch = RSF_EPOCH_W'(gen[w] + 1);
      exp_drop[DROP_RESYNC] += held[w].size();
      drain += out_cells[w];
      old_held[w] = held[w];
      old_expected[w] = expected[w];
      held[w].delete();
      out_cells[w] = 0;
      flush_due[w]++;
      gen[w]++;
      synced[w] = 1;
      expected[w] = seq;
      crd_freed[w] = seq;
      limit[w] = seq_add(seq, RSF_WINDOW - 16);
      src_next[w] = seq;
      sender_next[w] = seq;
      progress[w] = cycle;
      gap_pending[w] = 0;
      for (int p = 0; p < RSF_NUM_PLANES; p++)
        for (int k = plane_q[p].size() - 1; k >= 0; k--)
          if (plane_q[p][k] >= 0 && cell_win[plane_q[p][k]] == w && !cell_sched[plane_q[p][k]]) begin
            cell_lost[plane_q[p][k]] = 1;
            plane_q[p].delete(k);
          end
      sync_out = w;
      sync_sent_at = cycle;
      upd_q.push_front(w);
    end

    // grants up to the window, then one update per cycle
    for (int w = 0; w < RSF_NUM_WIN; w++) begin
      if (synced[w] && cycle % 16 == w % 16 && sync_out != w) begin
        int top = seq_add(crd_freed[w], RSF_WINDOW - int'($urandom_range(8)));
        if (seq_dist(limit[w], top) < RSF_SEQ_HALF && top != limit[w]) grant(w, top);
      end
      if (synced[w] && cycle % 128 == (w * 2) % 128 && src_next[w] != sender_next[w]) begin
        src_next[w] = sender_next[w];
        if (!upd_pending(w)) upd_q.push_back(w);
      end
    end
    vif.crd_win_upd_valid = 0;
    if (upd_q.size() != 0) begin
      int w = upd_q.pop_front();
      vif.crd_win_upd_valid = 1;
      vif.crd_win_upd_win = RSF_WIN_W'(w);
      vif.crd_win_upd_limit = RSF_SEQ_W'(limit[w]);
      vif.crd_win_upd_src_next = RSF_SEQ_W'(src_next[w]);
      vif.crd_win_upd_synced = synced[w];
      limit_sent[w] = limit[w];
    end

    // sender, sequence order per flow and plane order per plane
    if (send_new)
      for (int w = 0; w < RSF_NUM_WIN; w++)
        if (active[w] && synced[w] && sync_out != w && seq_dist(sender_next[w], limit_sent[w]) < RSF_SEQ_HALF
            && sender_next[w] != limit_sent[w] && in_flight() < 24 && $urandom_range(99) < send_pct) begin
          int id = new_cell(w, sender_next[w]);
          sender_next[w] = seq_add(sender_next[w], 1);
          if ($urandom_range(99) < loss_pct) cell_lost[id] = 1;
          else send_on_plane(id, pick_plane(w / RSF_NUM_CLASSES));
          if (!cell_lost[id] && $urandom_range(99) < dup_pct) begin
            dup_due.push_back(cycle + rand_range(30, 300));
            dup_id.push_back(id);
          end
        end
    for (int k = dup_due.size() - 1; k >= 0; k--)
      if (dup_due[k] <= cycle) begin
        int id = new_cell(cell_win[dup_id[k]], cell_seq[dup_id[k]]);
        cell_gen[id] = cell_gen[dup_id[k]];
        cell_ts[id] = cell_ts[dup_id[k]];
        cell_done[dup_id[k]] = 1;
        send_on_plane(id, pick_plane());
        dup_due.delete(k);
        dup_id.delete(k);
      end
    if (junk_pct != 0 && $urandom_range(999) < junk_pct) begin
      int w = int'($urandom_range(RSF_NUM_WIN - 1));
      send_on_plane(new_cell(w, seq_add(limit[w], rand_range(70, 1000))), pick_plane());
    end
    if (sched_pct != 0 && $urandom_range(999) < sched_pct) begin
      int w = int'($urandom_range(RSF_NUM_WIN - 1));
      int id = new_cell(w, sched_next[w/4]);
      sched_next[w/4] = seq_add(sched_next[w/4], 1);
      cell_sched[id] = 1;
      send_on_plane(id, pick_plane());
    end

    // peer updates from accepted control cells
    vif.crd_peer_upd_valid = 0;
    if (upd_due) begin
      vif.crd_peer_upd_valid = 1;
      vif.crd_peer_upd_peer = RSF_EP_W'(upd_src);
      vif.crd_peer_upd_tx_mask = upd_mask;
      vif.crd_peer_upd_rx_mask = 4'hF;
      vif.crd_peer_upd_restart = upd_restart;
      upd_due = 0;
    end else if (peer_q.size() != 0) begin
      int src = peer_q.pop_front();
      vif.crd_peer_upd_valid = 1;
      vif.crd_peer_upd_peer = RSF_EP_W'(src);
      vif.crd_peer_upd_tx_mask = tx_mask[src];
      vif.crd_peer_upd_rx_mask = 4'hF;
      vif.crd_peer_upd_restart = peer_restart_q.pop_front();
    end

    // control cells carry stamps of every source on every live plane
    vif.spr_stamp_valid = 0;
    if (ctl_period != 0 && cycle % ctl_period == 0)
      for (int src = 0; src < RSF_NUM_EP; src++)
        for (int p = 0; p < RSF_NUM_PLANES; p++)
          if (plane_up[p] && !plane_drop[p] && tx_mask[src][p]
              && (active[4*src] || active[4*src+1] || active[4*src+2] || active[4*src+3])) begin
            push_stamp(p, src, int'(vif.cal_time[23:0]), ctl_accepted ? 0 : -1, tx_mask[src], 4'hF);
          end

    // plane delivery: at most one stamp and one cell handshake per cycle
    for (int p = 0; p < RSF_NUM_PLANES; p++)
      if (!plane_stall[p] && plane_q[p].size() != 0 && plane_q[p][0] < 0 && !vif.spr_stamp_valid
          && cycle - last_stamp >= 2 && cycle - plane_stamp_at[p] >= plane_gap) begin
        int k = -1 - plane_q[p].pop_front();
        plane_stamp_at[p] = cycle;
        last_stamp = cycle;
        vif.spr_stamp_valid = 1;
        vif.spr_stamp_src = RSF_EP_W'(stamp_src[k]);
        vif.spr_stamp_plane = RSF_PLANE_W'(p);
        vif.spr_stamp_ts = RSF_TS_W'(stamp_ts[k]);
        vif.spr_stamp_up_mask = stamp_up[k];
        if (stamp_upd[k] >= 0) begin
          upd_due = 1;
          upd_src = stamp_src[k];
          upd_restart = stamp_upd[k] == 1;
          upd_mask = stamp_mask[k];
        end
      end
    if (cur >= 0) begin
      wait_cycles++;
      if (wait_cycles == 64) fail("received cell waited 64 cycles for rob_rx_ready");
    end
    if (cur < 0 && $urandom_range(99) < rx_pct) begin
      int p = int'($urandom_range(RSF_NUM_PLANES - 1));
      repeat (RSF_NUM_PLANES) begin
        if (!plane_stall[p] && plane_q[p].size() != 0 && plane_q[p][0] >= 0
            && cycle - plane_stamp_at[p] >= plane_gap && int'($urandom_range(plane_weight[p] - 1)) == 0) begin
          cur = plane_q[p].pop_front();
          plane_stamp_at[p] = cycle;
          cur_plane = p;
          break;
        end
        p = (p + 1) % RSF_NUM_PLANES;
      end
    end
    vif.spr_rx_valid = cur >= 0;
    if (cur >= 0) begin
      logic [63:0] hdr = '0;
      hdr[RSF_HDR_SRC_HI:RSF_HDR_SRC_LO] = RSF_EP_W'(cell_win[cur] / RSF_NUM_CLASSES);
      hdr[RSF_HDR_CLASS_HI:RSF_HDR_CLASS_LO] = RSF_CLASS_W'(cell_win[cur] % RSF_NUM_CLASSES);
      hdr[RSF_HDR_KIND_HI:RSF_HDR_KIND_LO] = cell_sched[cur] ? RSF_KIND_SCHED : RSF_KIND_CREDIT;
      hdr[RSF_HDR_SEQ_HI:RSF_HDR_SEQ_LO] = RSF_SEQ_W'(cell_seq[cur]);
      hdr[RSF_HDR_TS_HI:RSF_HDR_TS_LO] = RSF_TS_W'(cell_ts[cur]);
      hdr[RSF_HDR_SOP] = cell_sop[cur];
      hdr[RSF_HDR_EOP] = cell_eop[cur];
      hdr[RSF_HDR_SIZE_HI:RSF_HDR_SIZE_LO] = RSF_SIZE_W'(cell_size[cur]);
      vif.spr_rx_hdr = hdr;
      vif.spr_rx_data = payload(cur);
      vif.spr_rx_plane = RSF_PLANE_W'(cur_plane);
    end
    for (int p = 0; p < RSF_NUM_PLANES; p++) vif.spr_plane_up[p] = plane_up[p];

    // release descriptors
    vif.rsm_rel_ready = $urandom_range(99) < rel_ready_pct;

    // reads and frees, one cell at a time
    vif.rsm_free_valid = 0;
    if (rd_state == 3) begin
      int w = cell_win[rd_id];
      vif.rsm_free_valid = 1;
      vif.rsm_free_addr = RSF_ROB_AW'(rd_addr);
      vif.rsm_free_win = RSF_WIN_W'(w);
      vif.rsm_free_epoch = RSF_EPOCH_W'(cell_gen[rd_id]);
      if (cell_gen[rd_id] == gen[w]) out_cells[w]--;
      else drain--;
      rd_state = 0;
    end else if (rd_state == 0 && rel_q_id.size() != 0 && $urandom_range(3) != 0 && !rsm_hold) begin
      int id = rel_q_id.pop_front();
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

    vif.cal_time = vif.cal_time + 1;
    vif.sm_tv_req = (cycle % 512) == 200;
  endfunction

  function int in_flight();
    int n = 0;
    for (int p = 0; p < RSF_NUM_PLANES; p++) foreach (plane_q[p][k]) if (plane_q[p][k] >= 0) n++;
    return n;
  endfunction

  task reset_and_enable();
    vif.rst_n = 0;
    vif.csr_enable = 0;
    vif.csr_gap_timeout = RSF_TMO_W'(gap_timeout);
    vif.csr_sched_part = 9'd128;
    vif.csr_delay = 13'(delay);
    vif.cal_time = 48'h1000;
    vif.cal_locked = 1;
    vif.cal_sf_start = 0;
    vif.spr_rx_valid = 0;
    vif.spr_rx_plane = '0;
    vif.spr_rx_hdr = '0;
    vif.spr_rx_data = '0;
    vif.spr_stamp_valid = 0;
    vif.spr_stamp_src = '0;
    vif.spr_stamp_plane = '0;
    vif.spr_stamp_ts = '0;
    vif.spr_stamp_close = 0;
    vif.spr_stamp_up_mask = '1;
    vif.spr_plane_up = '1;
    vif.crd_peer_upd_valid = 0;
    vif.crd_peer_upd_peer = '0;
    vif.crd_peer_upd_rx_mask = '1;
    vif.crd_peer_upd_tx_mask = '1;
    vif.crd_peer_upd_restart = 0;
    vif.crd_win_upd_valid = 0;
    vif.crd_win_upd_win = '0;
    vif.crd_win_upd_limit = '0;
    vif.crd_win_upd_src_next = '0;
    vif.crd_win_upd_synced = 0;
    vif.crd_sync_valid = 0;
    vif.crd_sync_win = '0;
    vif.crd_sync_seq = '0;
    vif.crd_sync_epoch = '0;
    vif.rsm_rel_ready = 0;
    vif.rsm_rd_valid = 0;
    vif.rsm_rd_addr = '0;
    vif.rsm_free_valid = 0;
    vif.rsm_free_addr = '0;
    vif.rsm_free_win = '0;
    vif.rsm_free_epoch = '0;
    vif.sm_kill = 0;
    vif.sm_latent = 0;
    vif.sm_tv_req = 0;
    rsm_hold = 0;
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
  task drain_all();
    send_new = 0;
    sched_pct = 0;
    run(3 * gap_timeout + 2000);
  endtask

  // Slow traffic on one window, with a gap timeout long enough that every
  // early skip must come from the plane-order rule
  task start_loss_test(int w);
    gap_timeout = 20000;
    send_pct = 40;
    ctl_period = 100;
    reset_and_enable();
    open_window(w, 700);
  endtask

  task settle_plane(int plane);
    int waited = 0;
    while (plane_q[plane].size() != 0 && waited < 2000) begin
      run(1);
      waited++;
    end
    if (plane_q[plane].size() != 0) fail($sformatf("plane %0d did not drain", plane));
  endtask

  function int cells_waiting(int plane);
    int n = 0;
    foreach (plane_q[plane][k]) if (plane_q[plane][k] >= 0) n++;
    return n;
  endfunction

  task lose_cells(int plane, int times);
    repeat (times) begin
      drop_next[plane] = 1;
      run(150);
    end
  endtask

  // Ten losses on the plane, at least half of them skipped by plane order
  task check_plane_order_losses(int plane);
    run(500);
    lose_cells(plane, 10);
    if (timeout_skips != 0) fail($sformatf("%0d skips waited for the timeout", timeout_skips));
    if (plane_skips < 5) fail($sformatf("only %0d of 10 losses skipped by plane order", plane_skips));
  endtask

  task drain_and_finish();
    gap_timeout = 2000;
    vif.csr_gap_timeout = 16'd2000;
    drain_all();
    finish();
  endtask

  function void finish();
    string names[4] = '{"unsynced", "window", "duplicate", "resync"};
    int total = 0;
    for (int w = 0; w < RSF_NUM_WIN; w++) begin
      total += released[w];
      if (!send_new && synced[w] && held[w].size() != 0)
        fail($sformatf("window %0d still holds %0d cells after draining", w, held[w].size()));
      if (!send_new && synced[w] && crd_freed[w] != expected[w] && rel_q_id.size() == 0 && rd_state == 0)
        fail($sformatf("window %0d freed %0d, expected %0d after draining", w, crd_freed[w], expected[w]));
    end
    if (!send_new && rel_q_id.size() == 0 && rd_state == 0 && int'(vif.rob_drain_cells) != drain)
      fail($sformatf("drain count %0d, expected %0d", vif.rob_drain_cells, drain));
    if (seen_drop[DROP_UNSYNCED] != exp_drop[DROP_UNSYNCED])
      fail($sformatf("unsynced drops %0d, expected %0d", seen_drop[DROP_UNSYNCED], exp_drop[DROP_UNSYNCED]));
    // A copy that arrives while its first cell is being released can count either way
    if (seen_drop[DROP_WINDOW] + seen_drop[DROP_DUPLICATE] != exp_drop[DROP_WINDOW] + exp_drop[DROP_DUPLICATE])
      fail($sformatf("window and duplicate drops %0d + %0d, expected %0d + %0d", seen_drop[DROP_WINDOW],
                     seen_drop[DROP_DUPLICATE], exp_drop[DROP_WINDOW], exp_drop[DROP_DUPLICATE]));
    if (seen_drop[DROP_RESYNC] != exp_drop[DROP_RESYNC])
      fail($sformatf("resync drops %0d, expected %0d", seen_drop[DROP_RESYNC], exp_drop[DROP_RESYNC]));
    for (int w = 0; w < RSF_NUM_WIN; w++)
      if (flush_due[w] != 0) fail($sformatf("window %0d never flushed after its sync", w));
    begin
      int sched_counted = 0;
      for (int k = 4; k < RSF_ROB_NDROP; k++) sched_counted += seen_drop[k];
      if (sched_counted != sched_drops)
        fail($sformatf("scheduled drops counted %0d, expected %0d", sched_counted, sched_drops));
    end
    if (sched_due.size() != 0) fail($sformatf("%0d scheduled cells never presented", sched_due.size()));
    $display("%s: %0d cells released, %0d gap skips (%0d by plane order, longest wait %0d, %0d by timeout), %0d scheduled, %0d scheduled drops",
             name, total, skips, plane_skips, max_plane_skip_wait, timeout_skips, sched_seen, sched_drops);
    $display("%s: drops seen %0d/%0d/%0d/%0d expected %0d/%0d/%0d/%0d (%s, %s, %s, %s), %0d syncs acked", name,
             seen_drop[0], seen_drop[1], seen_drop[2], seen_drop[3], exp_drop[0], exp_drop[1], exp_drop[2],
             exp_drop[3], names[0], names[1], names[2], names[3], acks);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
  endfunction
endclass
