// Plane join handshake of one source toward one peer, checked at the plane links

class rsf_join_watch;
  int src;
  int dst;
  int plane;
  rsf_scoreboard sb;

  // Bit of lane 4 that must be set in an echo that opens the plane, or -1 for none
  int echo_valid_bit = -1;

  // Source side, from its own control cells toward dst
  bit in_mask = 1;
  int last_epoch = -1;
  bit joining;
  int join_epoch;
  longint join_seen = -1;
  int join_cells;
  longint echo_at = -1;
  longint unmarked_at = -1;
  int joins;
  int echoed_joins;

  // The peer accepts control cells delivered from dst_live on. A test moves it past the peer's
  // reset and quiet period, and we keep it early there, so a doubtful delivery counts as accepted.
  longint dst_live;

  // Control cells of the source delivered to the peer since the join began
  longint delivered_end[$];
  int delivered_epoch[$];

  // Every control cell of the peer delivered to the source, kept while log_echoes is set
  bit log_echoes;
  longint echo_end[$];
  longint echo_start[$];
  int echo_value[$];
  bit echo_valid[$];
  bit echo_restart[$];

  // Control cells of the source as they entered a plane, kept while log_sends is set
  bit log_sends;
  longint send_start[$];
  int send_epoch[$];
  bit send_joined[$];

  // Control cells of the source as they reached the peer, kept while log_sends is set
  longint reach_end[$];
  int reach_epoch[$];
  bit reach_joined[$];

  // Findings
  int early_cells;
  int early_joins;
  bit early_this_join;
  int false_echoes;
  int unmarked_echoes;

  function new(int source, int peer, int watched_plane, rsf_scoreboard board);
    src = source;
    dst = peer;
    plane = watched_plane;
    sb = board;
  endfunction

  function bit is_control(rsf_cell item, int from, int to);
    rsf_hdr_t h = rsf_decode_hdr(item.hdr);
    return h.kind == RSF_KIND_CTRL && h.src == from && h.dst == to && !item.payload[RSF_CTL_CLOSE];
  endfunction

  function int mask_epoch(rsf_cell item);
    return int'(item.payload[RSF_CTL_MASK_EPOCH_LO+:RSF_EPOCH_W]);
  endfunction

  function int echo_epoch(rsf_cell item);
    return int'(item.payload[RSF_CTL_ECHO_EPOCH_LO+:RSF_EPOCH_W]);
  endfunction

  function bit echo_marked(rsf_cell item);
    return echo_valid_bit < 0 || item.payload[echo_valid_bit];
  endfunction

  // The peer held a cell of the join's epoch before it sent item
  function bit genuine(rsf_cell item);
    foreach (delivered_end[i])
    if (delivered_epoch[i] == join_epoch && delivered_end[i] >= dst_live &&
        delivered_end[i] < item.start)
      return 1;
    return 0;
  endfunction

  // Cell complete at a plane input. Cells of one endpoint finish in the order they started,
  // because every cell takes 18 beats.
  function void sent(int p, int ep, rsf_cell item);
    rsf_hdr_t h = rsf_decode_hdr(item.hdr);
    if (ep != src || h.dst != dst) return;

    if (is_control(item, src, dst) && !item.payload[RSF_CTL_RESTART]) begin
      bit now_in = item.payload[RSF_CTL_TXMASK_LO+plane];
      if (log_sends) begin
        send_start.push_back(item.start);
        send_epoch.push_back(mask_epoch(item));
        send_joined.push_back(now_in);
      end

      // A cell loaded in the cycle of the gain still shows the old epoch, so the join takes the
      // epoch of every cell until the echo comes
      if (now_in && !in_mask) begin
        joining = 1;
        join_seen = item.start;
        echo_at = -1;
        unmarked_at = -1;
        early_this_join = 0;
        join_cells = 0;
        delivered_end.delete();
        delivered_epoch.delete();
        joins++;
      end
      if (now_in && joining) join_cells++;
      if (now_in && joining && echo_at < 0) join_epoch = mask_epoch(item);
      last_epoch = mask_epoch(item);
      if (!now_in) joining = 0;
      in_mask = now_in;
    end

    if (h.kind == RSF_KIND_CREDIT && p == plane && (!in_mask || (joining && echo_at < 0))) begin
      early_cells++;
      if (!early_this_join) begin
        early_this_join = 1;
        early_joins++;
        sb.error($sformatf(
                 "plane %0d: credit cell of ep%0d to ep%0d started at cycle %0d %s (join seen at %0d, epoch %0d)",
                 plane,
                 src,
                 dst,
                 item.start,
                 !in_mask ? "while its tx_mask leaves the plane out" :
                     unmarked_at >= 0 ? $sformatf("after an echo without its valid bit at %0d", unmarked_at) :
                     $sformatf("before ep%0d echoed the epoch with the plane", dst),
                 join_seen,
                 join_epoch
                 ));
      end
    end
  endfunction

  // Cell starting toward ep, whose last beat reaches it at end
  function void arrived(int p, int ep, rsf_cell item, longint end_cycle);
    if (ep == dst && is_control(item, src, dst) && !item.payload[RSF_CTL_RESTART]) begin
      if (joining) begin
        delivered_end.push_back(end_cycle);
        delivered_epoch.push_back(mask_epoch(item));
      end
      if (log_sends) begin
        reach_end.push_back(end_cycle);
        reach_epoch.push_back(mask_epoch(item));
        reach_joined.push_back(item.payload[RSF_CTL_TXMASK_LO+plane]);
      end
    end

    if (ep != src || !is_control(item, dst, src)) return;
    if (log_echoes) begin
      echo_end.push_back(end_cycle);
      echo_start.push_back(item.start);
      echo_value.push_back(echo_epoch(item));
      echo_valid.push_back(echo_valid_bit >= 0 && item.payload[echo_valid_bit]);
      echo_restart.push_back(item.payload[RSF_CTL_RESTART]);
    end
    if (!joining || echo_at >= 0 || echo_epoch(item) != join_epoch) return;
    if (!genuine(item)) false_echoes++;
    else if (!echo_marked(item)) begin
      unmarked_echoes++;
      if (unmarked_at < 0) unmarked_at = end_cycle;
    end
    else begin
      echo_at = end_cycle;
      echoed_joins++;
    end
  endfunction

  // The peer restarts and accepts nothing until the test says so
  function void peer_reset();
    dst_live = 64'sh7FFF_FFFF_FFFF_FFFF;
    delivered_end.delete();
    delivered_epoch.delete();
  endfunction

  function void clear_logs();
    echo_end.delete();
    echo_start.delete();
    echo_value.delete();
    echo_valid.delete();
    echo_restart.delete();
    send_start.delete();
    send_epoch.delete();
    send_joined.delete();
    reach_end.delete();
    reach_epoch.delete();
    reach_joined.delete();
  endfunction
endclass
