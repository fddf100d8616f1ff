// One switch plane with a FIFO and a credit-controlled link per endpoint

class rsf_plane_model;
  int index;
  int lat_min = 20;
  int lat_max = 200;
  int skew = 0;
  int ka_timeout = RSF_DEF_KA_TIMEOUT;
  bit alive = 1;
  bit link_to_ep[TB_NUM_EP];
  bit link_from_ep[TB_NUM_EP];
  bit ep_in_reset[TB_NUM_EP];
  rsf_scoreboard sb;
  longint misrouted;
  longint dead_link_losses;
  longint last_dead_link_loss = -1;
  longint killed_cells;

  // Control fields seen on the way in, for the cover points
  longint ctrl_dropped;
  bit seen_grant_resync;
  bit seen_sync_request;
  bit seen_restart;

  // An endpoint whose fault output is high may cut a cell short
  bit ep_silenced[TB_NUM_EP];
  longint cut_cells;

  // Cells leaving toward each endpoint, by source
  longint data_out[TB_NUM_EP][TB_NUM_EP];
  longint ctrl_out[TB_NUM_EP][TB_NUM_EP];
  longint last_restart_out[TB_NUM_EP][TB_NUM_EP];
  longint data_in_cells;

  // Link credit hooks for tests: credits toward an endpoint held back, extra credit pulses sent
  // anyway, and the credit pulses and cells seen in each direction
  bit credit_hold[TB_NUM_EP];
  int extra_credits[TB_NUM_EP];
  longint rx_credit_pulses[TB_NUM_EP];
  bit log_rx_credit;
  longint rx_credit_times[TB_NUM_EP][$];
  longint cells_started[TB_NUM_EP];
  longint cells_out[TB_NUM_EP];
  longint misrouted_data;

  // Start times of data and control cells toward each endpoint, kept while log_out is set
  bit log_out;
  longint out_times[TB_NUM_EP][TB_NUM_EP][$];

  // Cells from each endpoint in the order they entered, with the cycle of beat 0, kept while
  // log_in[ep] is set. A test drains the queues itself.
  bit log_in[TB_NUM_EP];
  rsf_cell in_log[TB_NUM_EP][$];
  longint in_log_start[TB_NUM_EP][$];

  // Control cells from src to dst are dropped on the way in while ctrl_hold[src][dst] is set. The
  // newest one is kept, so that a test can end the silence with it at a cycle of its choice.
  bit ctrl_hold[TB_NUM_EP][TB_NUM_EP];
  longint ctrl_held[TB_NUM_EP][TB_NUM_EP];
  rsf_cell ctrl_held_last[TB_NUM_EP][TB_NUM_EP];
  longint ctrl_held_start[TB_NUM_EP][TB_NUM_EP];

  // Control cells from src to dst whose tx_mask shares a bit with tx_mask_drop[src][dst] are
  // dropped on the way in, so that a test can leave a plane's own cells to announce it
  bit [RSF_NUM_PLANES-1:0] tx_mask_drop[TB_NUM_EP][TB_NUM_EP];
  longint tx_mask_drops;

  // A non-negative backlog_report[src][dst][c] replaces the backlog of every request from src to
  // dst for class c whose backlog is not zero, as a source with a deeper queue would report it
  int backlog_report[TB_NUM_EP][TB_NUM_EP][RSF_NUM_CLASSES];
  longint backlog_rewrites;

  // A non-negative grant_freeze[src][dst][c] replaces the limit of every grant from src to dst
  // for class c that is valid and no resync, so dst sees no new credit while src grants it.
  // grant_real keeps the newest limit src sent for class c before the rewrite.
  int grant_freeze[TB_NUM_EP][TB_NUM_EP][RSF_NUM_CLASSES];
  int grant_real[TB_NUM_EP][TB_NUM_EP][RSF_NUM_CLASSES];
  longint grant_rewrites;

  // Link credit count of each endpoint's transmitter on this plane, as the pins show it, checked
  // at every beat 0 while tx_watch[ep] is set. The endpoint clears its count when it takes the
  // plane down after ep_ka_timeout[ep] cycles of receive silence. We only know that cycle to within
  // down_slack cycles, so one copy is cleared early and one late, and a start is wrong only when
  // both copies are empty.
  bit tx_watch[TB_NUM_EP];
  int ep_ka_timeout[TB_NUM_EP];
  int down_slack = 2;
  int tx_early[TB_NUM_EP];
  int tx_late[TB_NUM_EP];
  longint rx_last[TB_NUM_EP];
  longint tx_downs[TB_NUM_EP];
  longint tx_starts[TB_NUM_EP];
  longint tx_bad_starts[TB_NUM_EP];

  // Beat-0 cycle and header of every cell from each endpoint, kept while log_headers is set
  bit log_headers;
  longint in_times[TB_NUM_EP][$];
  bit [63:0] in_hdrs[TB_NUM_EP][$];

  // Cells toward a muted endpoint are lost in the plane, while link credits keep flowing both ways
  bit out_mute[TB_NUM_EP];
  longint muted_cells;

  // Set by a test while an endpoint still holds this plane down after its link came back. Peers
  // that have not heard its new receive mask keep sending on the plane, and such a credit cell can
  // reach the endpoint after its window has skipped it.
  bit held_down[TB_NUM_EP];
  longint unsure_cells;

  // Nothing starts toward ep before out_hold_until[ep], so a test can time the cells queued there
  longint out_hold_until[TB_NUM_EP];

  // Sees every cell that enters the plane and every cell that starts toward an endpoint
  rsf_join_watch watch;

  // Endpoint to plane
  int in_beat[TB_NUM_EP];
  bit [63:0] in_hdr[TB_NUM_EP];
  bit [RSF_CELL_BITS-1:0] in_payload[TB_NUM_EP];
  longint in_start[TB_NUM_EP];
  int in_credit[TB_NUM_EP];
  int credit_owed[TB_NUM_EP];
  int in_silent[TB_NUM_EP];

  // Plane to endpoint
  rsf_cell out_queue[TB_NUM_EP][$];
  int out_credit[TB_NUM_EP];
  rsf_cell out_cell[TB_NUM_EP];
  int out_beat[TB_NUM_EP];

  // Pins, sampled and driven by the harness
  bit [31:0] pin_tx_data[TB_NUM_EP];
  bit pin_tx_valid[TB_NUM_EP];
  bit pin_rx_credit[TB_NUM_EP];
  bit [31:0] pin_rx_data[TB_NUM_EP];
  bit pin_rx_valid[TB_NUM_EP];
  bit pin_tx_credit[TB_NUM_EP];

  function new(int plane_index, rsf_scoreboard board);
    index = plane_index;
    sb = board;
    for (int e = 0; e < TB_NUM_EP; e++) begin
      link_to_ep[e]   = 1;
      link_from_ep[e] = 1;
    end
    for (int e = 0; e < TB_NUM_EP; e++) ep_ka_timeout[e] = RSF_DEF_KA_TIMEOUT;
    foreach (backlog_report[s, d, c]) begin
      backlog_report[s][d][c] = -1;
      grant_freeze[s][d][c] = -1;
      grant_real[s][d][c] = -1;
    end
  endfunction

  // Endpoint to plane direction
  function bit link_ok(int ep);
    return alive && link_from_ep[ep] && !ep_in_reset[ep];
  endfunction

  // Plane to endpoint direction
  function bit link_out_ok(int ep);
    return alive && link_to_ep[ep] && !ep_in_reset[ep];
  endfunction

  // Endpoint reset: partial cells vanish and both credit directions start over
  function void set_endpoint_reset(int ep, bit in_reset);
    if (in_reset && !ep_in_reset[ep]) begin
      in_beat[ep] = 0;
      in_credit[ep] = 0;
      credit_owed[ep] = 0;
      out_credit[ep] = 0;
      out_cell[ep] = null;
      out_beat[ep] = 0;
    end
    if (!in_reset && ep_in_reset[ep]) begin
      credit_owed[ep] = RSF_RX_BUF_CELLS;
      in_silent[ep]   = 0;
    end
    ep_in_reset[ep] = in_reset;
  endfunction

  // A cell made up by a test, queued toward ep behind the cells already waiting
  function void inject(int ep, rsf_cell item, longint now);
    item.injected = 1;
    item.in_plane = index;
    item.ready = now;
    out_queue[ep].push_back(item);
  endfunction

  function void kill();
    alive = 0;
    for (int e = 0; e < TB_NUM_EP; e++) flush_link(e, "plane killed");
  endfunction

  function void revive();
    alive = 1;
    for (int e = 0; e < TB_NUM_EP; e++) restart_link(e);
  endfunction

  // Kills the plane-to-endpoint direction, and the other one too unless one_way is set
  function void kill_link(int ep, bit one_way);
    link_to_ep[ep] = 0;
    if (!one_way) link_from_ep[ep] = 0;
    flush_link(ep, "link killed");
  endfunction

  function void revive_link(int ep);
    link_to_ep[ep]   = 1;
    link_from_ep[ep] = 1;
    restart_link(ep);
  endfunction

  function void flush_link(int ep, string why);
    killed_cells += out_queue[ep].size();
    foreach (out_queue[ep][i]) sb.link_lost(index, out_queue[ep][i], why);
    out_queue[ep].delete();
    credit_owed[ep] = 0;
  endfunction

  // Link restart rule: the plane forgets the credits it held and the silence timer re-advertises its own
  function void restart_link(int ep);
    out_credit[ep] = 0;
    in_silent[ep]  = 0;
  endfunction

  // Starts the count full, as after the two credits of an enable
  function void watch_tx(int ep, longint now);
    tx_watch[ep] = 1;
    tx_early[ep] = RSF_RX_BUF_CELLS;
    tx_late[ep]  = RSF_RX_BUF_CELLS;
    rx_last[ep]  = now;
  endfunction

  // Runs before the pins of the cycle before are cleared: a credit pulse or receive beat driven
  // then reaches the endpoint in this cycle, and a beat 0 seen now was on the wire in it
  function void check_tx_credit(int ep, longint now);
    longint silent;
    if (!tx_watch[ep] || ep_in_reset[ep]) return;
    if (pin_rx_valid[ep]) rx_last[ep] = now;
    silent = now - rx_last[ep];

    if (silent == ep_ka_timeout[ep] - down_slack) tx_early[ep] = 0;
    if (pin_tx_credit[ep] && tx_early[ep] < RSF_RX_BUF_CELLS) tx_early[ep]++;
    if (pin_tx_credit[ep] && tx_late[ep] < RSF_RX_BUF_CELLS) tx_late[ep]++;
    if (silent == ep_ka_timeout[ep] + down_slack) begin
      tx_late[ep] = 0;
      tx_downs[ep]++;
    end

    if (pin_tx_valid[ep] && in_beat[ep] == 0) begin
      tx_starts[ep]++;
      if (tx_early[ep] == 0 && tx_late[ep] == 0) begin
        tx_bad_starts[ep]++;
        if (tx_bad_starts[ep] <= 5)
          sb.error($sformatf(
                   "plane %0d: ep%0d started a cell in cycle %0d with its link credit count at zero (receive side silent %0d cycles, KA_TIMEOUT %0d)",
                   index, ep, now, silent, ep_ka_timeout[ep]));
      end
      if (tx_early[ep] > 0) tx_early[ep]--;
      if (tx_late[ep] > 0) tx_late[ep]--;
    end
  endfunction

  function void step(longint now);
    for (int e = 0; e < TB_NUM_EP; e++) begin
      check_tx_credit(e, now);
      pin_tx_credit[e] = 0;
      pin_rx_valid[e]  = 0;
      pin_rx_data[e]   = 0;
      if (ep_in_reset[e]) continue;
      receive(e, now);
      transmit(e, now);
    end
  endfunction

  function void receive(int ep, longint now);
    if (pin_rx_credit[ep]) begin
      rx_credit_pulses[ep]++;
      if (log_rx_credit) rx_credit_times[ep].push_back(now);
    end
    if (pin_rx_credit[ep] && link_ok(ep) && out_credit[ep] < RSF_RX_BUF_CELLS) out_credit[ep]++;

    if (pin_tx_valid[ep]) begin
      in_silent[ep] = 0;
      if (in_beat[ep] == 0) begin
        cells_started[ep]++;
        if (in_credit[ep] == 0)
          sb.error($sformatf("plane %0d: ep%0d started a cell without a link credit", index, ep));
        else in_credit[ep]--;
        in_start[ep] = now;
      end
      if (in_beat[ep] < RSF_HDR_BEATS) in_hdr[ep][32*(1-in_beat[ep])+:32] = pin_tx_data[ep];
      else in_payload[ep][32*(in_beat[ep]-RSF_HDR_BEATS)+:32] = pin_tx_data[ep];
      in_beat[ep]++;
      if (in_beat[ep] == RSF_CELL_BEATS) begin
        in_beat[ep] = 0;
        cell_arrived(ep, now);
      end
    end else begin
      if (in_beat[ep] != 0 && ep_silenced[ep]) begin
        cut_cells++;
        in_beat[ep] = 0;
      end
      if (in_beat[ep] != 0) begin
        sb.error($sformatf(
                 "plane %0d: ep%0d dropped valid after beat %0d of a cell", index, ep, in_beat[ep]
                 ));
        in_beat[ep] = 0;
      end
      if (link_ok(ep)) begin
        in_silent[ep]++;
        if (in_silent[ep] >= ka_timeout) begin
          in_silent[ep]   = 0;
          credit_owed[ep] = RSF_RX_BUF_CELLS;
        end
      end
    end

    if (credit_owed[ep] > 0 && link_out_ok(ep) && !credit_hold[ep]) begin
      credit_owed[ep]--;
      pin_tx_credit[ep] = 1;
      if (in_credit[ep] < RSF_RX_BUF_CELLS) in_credit[ep]++;
    end else if (extra_credits[ep] > 0 && link_out_ok(ep)) begin
      extra_credits[ep]--;
      pin_tx_credit[ep] = 1;
      if (in_credit[ep] < RSF_RX_BUF_CELLS) in_credit[ep]++;
    end
  endfunction

  function void note_control(rsf_cell item);
    rsf_ctl_lane_t lane;
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      lane = rsf_decode_lane(item.payload, c);
      if (lane.gnt_valid && lane.gnt_resync) seen_grant_resync = 1;
      if (lane.req_valid && lane.req_sync) seen_sync_request = 1;
    end
    if (item.payload[RSF_CTL_RESTART]) seen_restart = 1;
  endfunction

  function void cell_arrived(int ep, longint now);
    rsf_cell item = new;
    int dst;
    int action;
    item.hdr = in_hdr[ep];
    item.payload = in_payload[ep];
    item.in_plane = index;
    item.start = in_start[ep];
    dst = item.hdr[RSF_HDR_DST_HI:RSF_HDR_DST_LO];
    if (watch != null) watch.sent(index, ep, item);
    if (log_in[ep]) begin
      in_log[ep].push_back(item);
      in_log_start[ep].push_back(in_start[ep]);
    end
    if (log_headers) begin
      in_times[ep].push_back(in_start[ep]);
      in_hdrs[ep].push_back(item.hdr);
    end
    if (!link_ok(ep)) begin
      void'(sb.link_check(index, ep, item));
      sb.trace("dead", index, item, now);
      killed_cells++;
      sb.link_lost(index, item, "plane or link down");
      return;
    end
    credit_owed[ep]++;
    action = sb.link_in(index, ep, item, now);
    if (item.hdr[RSF_HDR_KIND_HI:RSF_HDR_KIND_LO] == RSF_KIND_CREDIT) data_in_cells++;
    if (item.hdr[RSF_HDR_KIND_HI:RSF_HDR_KIND_LO] == RSF_KIND_CTRL) note_control(item);
    if (action == 1) begin
      if (item.hdr[RSF_HDR_KIND_HI:RSF_HDR_KIND_LO] == RSF_KIND_CTRL) ctrl_dropped++;
      sb.link_lost(index, item, "injected drop");
      return;
    end
    if (action == 2) begin
      item.hdr[RSF_HDR_SEQ_LO] = !item.hdr[RSF_HDR_SEQ_LO];
      item.corrupted = 1;
    end
    if (item.hdr[RSF_HDR_KIND_HI:RSF_HDR_KIND_LO] == RSF_KIND_CTRL && dst < TB_NUM_EP) begin
      if ((tx_mask_drop[ep][dst] & item.payload[RSF_CTL_TXMASK_LO+:RSF_NUM_PLANES]) != 0) begin
        tx_mask_drops++;
        return;
      end
      if (ctrl_hold[ep][dst]) begin
        ctrl_held[ep][dst]++;
        ctrl_held_last[ep][dst]  = item;
        ctrl_held_start[ep][dst] = in_start[ep];
        return;
      end
      rewrite_backlog(ep, dst, item);
      rewrite_grant(ep, dst, item);
    end
    if (dst >= TB_NUM_EP) begin
      misrouted++;
      if (item.hdr[RSF_HDR_KIND_HI:RSF_HDR_KIND_LO] == RSF_KIND_CREDIT ||
          item.hdr[RSF_HDR_KIND_HI:RSF_HDR_KIND_LO] == RSF_KIND_SCHED)
        misrouted_data++;
      return;
    end
    if (!link_out_ok(dst) && !ep_in_reset[dst]) begin
      dead_link_losses++;
      last_dead_link_loss = now;
      sb.trace("dropped", index, item, now);
      sb.link_lost(index, item, "output link down");
      return;
    end
    if (held_down[dst] && item.hdr[RSF_HDR_KIND_HI:RSF_HDR_KIND_LO] == RSF_KIND_CREDIT) begin
      unsure_cells++;
      sb.link_unsure(index, item);
    end
    item.ready = in_start[ep] + lat_min + skew +
        (lat_max > lat_min ? $urandom_range(lat_max - lat_min) : 0);
    out_queue[dst].push_back(item);
  endfunction

  function void transmit(int ep, longint now);
    if (out_mute[ep]) begin
      muted_cells += out_queue[ep].size();
      foreach (out_queue[ep][i]) sb.link_lost(index, out_queue[ep][i], "output muted");
      out_queue[ep].delete();
    end
    if (out_cell[ep] == null && out_queue[ep].size() > 0 && link_out_ok(
            ep
        ) && out_credit[ep] > 0 && out_queue[ep][0].ready <= now && now >= out_hold_until[ep]) begin
      out_cell[ep] = out_queue[ep].pop_front();
      out_beat[ep] = 0;
      out_credit[ep]--;
      cells_out[ep]++;
      sb.link_out(index, ep, out_cell[ep], now);
      note_out(ep, out_cell[ep], now);
      if (watch != null) watch.arrived(index, ep, out_cell[ep], now + RSF_CELL_BEATS);
    end
    if (out_cell[ep] != null) begin
      pin_rx_valid[ep] = 1;
      if (out_beat[ep] < RSF_HDR_BEATS) pin_rx_data[ep] = out_cell[ep].hdr[32*(1-out_beat[ep])+:32];
      else pin_rx_data[ep] = out_cell[ep].payload[32*(out_beat[ep]-RSF_HDR_BEATS)+:32];
      out_beat[ep]++;
      if (out_beat[ep] == RSF_CELL_BEATS) out_cell[ep] = null;
    end
  endfunction

  function void note_out(int ep, rsf_cell item, longint now);
    rsf_hdr_t h = rsf_decode_hdr(item.hdr);
    if (h.src >= TB_NUM_EP || item.corrupted || item.injected) return;
    if (h.kind == RSF_KIND_CREDIT) data_out[ep][h.src]++;
    if (h.kind == RSF_KIND_CTRL) begin
      ctrl_out[ep][h.src]++;
      if (item.payload[RSF_CTL_RESTART]) begin
        last_restart_out[ep][h.src] = now;
        seen_restart = 1;
      end
    end
    if (log_out && h.kind != RSF_KIND_KEEPALIVE) out_times[ep][h.src].push_back(now);
  endfunction

  // Ends the hold of control cells from src to dst. With deliver set, the newest held cell goes on
  // toward dst at once, behind the cells already queued there.
  function void resume_ctrl(int src, int dst, bit deliver, longint now);
    rsf_cell item = ctrl_held_last[src][dst];
    ctrl_hold[src][dst] = 0;
    ctrl_held_last[src][dst] = null;
    if (!deliver || item == null || !link_out_ok(dst)) return;
    item.ready = now;
    out_queue[dst].push_back(item);
  endfunction

  // The request lanes are rewritten before the cell is queued, so the destination and the model
  // both see the reported backlog. The CRC-16 is computed again.
  function void rewrite_backlog(int src, int dst, rsf_cell item);
    bit changed = 0;
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      rsf_ctl_lane_t lane = rsf_decode_lane(item.payload, c);
      if (backlog_report[src][dst][c] < 0 || !lane.req_valid || lane.backlog == 0) continue;
      item.payload[c*RSF_CTL_LANE_W+RSF_CTL_REQ_BACKLOG_LO+:RSF_BACKLOG_W] =
          RSF_BACKLOG_W'(backlog_report[src][dst][c]);
      changed = 1;
    end
    if (!changed) return;
    item.payload[RSF_CTL_CRC_HI:RSF_CTL_CRC_LO] = rsf_crc16(item.payload);
    backlog_rewrites++;
  endfunction

  function void rewrite_grant(int src, int dst, rsf_cell item);
    bit changed = 0;
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      rsf_ctl_lane_t lane = rsf_decode_lane(item.payload, c);
      if (!lane.gnt_valid || lane.gnt_resync) continue;
      grant_real[src][dst][c] = lane.limit;
      if (grant_freeze[src][dst][c] < 0 || lane.limit == grant_freeze[src][dst][c]) continue;
      item.payload[c*RSF_CTL_LANE_W+RSF_CTL_GNT_LIMIT_LO+:RSF_SEQ_W] =
          RSF_SEQ_W'(grant_freeze[src][dst][c]);
      changed = 1;
    end
    if (!changed) return;
    item.payload[RSF_CTL_CRC_HI:RSF_CTL_CRC_LO] = rsf_crc16(item.payload);
    grant_rewrites++;
  endfunction

  // A credit cell that is not the last of its packet is on the wire from ep
  function bit mid_packet_on_wire(int ep);
    return !ep_in_reset[ep] && in_beat[ep] >= RSF_HDR_BEATS &&
        in_hdr[ep][RSF_HDR_KIND_HI:RSF_HDR_KIND_LO] == RSF_KIND_CREDIT && !in_hdr[ep][RSF_HDR_EOP];
  endfunction

  // Credit cells of one flow waiting inside the plane, optionally only those before the EOP
  function int queued_cells(int src, int dst, int cls, bit before_eop);
    int count = 0;
    foreach (out_queue[dst][i]) begin
      rsf_hdr_t h = rsf_decode_hdr(out_queue[dst][i].hdr);
      if (h.kind == RSF_KIND_CREDIT && h.src == src && h.cls == cls && (!before_eop || !h.eop))
        count++;
    end
    return count;
  endfunction
endclass
