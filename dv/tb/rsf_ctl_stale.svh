// Range of CTL_STALE over the judging orders and hold-off ends the receiver may take

// A control cell as it reached the receiver, start cycle at the plane output
typedef struct {
  longint start;
  int plane;
  int seq;
  bit restart;
} rsf_ctl_arrival_t;

// One set of judged cells and the receiver state it leaves, with the least and most stale counts
// of the orders that reach it
typedef struct {
  int taken[TB_NUM_PLANES];
  int tracked;
  bit restart;
  longint change;
  bit quiet;
  int low;
  int high;
} rsf_ctl_path_t;

class rsf_ctl_stale_range;
  // Cells of one peer from different planes that finish less than ORDER_WINDOW cycles apart may be
  // judged in either order. We take the same spread for the judging cycle itself, so a cell is
  // judged less than ORDER_WINDOW cycles after its last beat, and an announcement is chosen less
  // than ORDER_WINDOW cycles before its first beat.
  localparam int ORDER_WINDOW = 72;

  int tick;

  // Results per peer, keyed by how the cells near the end of the quiet period are classed
  int cached_low[string];
  int cached_high[string];

  function new(int quiet_cycles);
    tick = quiet_cycles / 16;
  endfunction

  // 0 quiet, 1 awake, 2 either, for a receiver whose quiet period ends at quiet_end
  function int quiet_class(longint start, longint quiet_end);
    if (start + RSF_CELL_BEATS + ORDER_WINDOW <= quiet_end) return 0;
    if (start >= quiet_end) return 1;
    return 2;
  endfunction

  function bit ahead(int seq, int tracked);
    int diff = rsf_seq_diff(seq, tracked);
    return tracked < 0 || (diff != 0 && diff < RSF_SEQ_HALF);
  endfunction

  function string path_key(rsf_ctl_path_t path);
    return $sformatf("%0d %0d %0d %0d %0d %0d %0d %0d", path.taken[0], path.taken[1],
                     path.taken[2], path.taken[3], path.tracked, path.restart, path.change,
                     path.quiet);
  endfunction

  // Smallest and largest count over every order of one peer's cells, for one quiet end
  function void peer_range(const ref rsf_ctl_arrival_t cells[$], input longint quiet_end,
                           output int low, output int high);
    rsf_ctl_arrival_t by_plane[TB_NUM_PLANES][$];
    rsf_ctl_path_t paths[$];
    rsf_ctl_path_t first;
    longint hold_short = 8 * tick - ORDER_WINDOW;
    longint hold_long = 9 * tick + ORDER_WINDOW;

    foreach (cells[i]) by_plane[cells[i].plane].push_back(cells[i]);
    foreach (first.taken[p]) first.taken[p] = 0;
    first.tracked = -1;
    first.restart = 0;
    first.change = -1;
    first.quiet = 1;
    first.low = 0;
    first.high = 0;
    paths.push_back(first);

    for (int step = 0; step < cells.size(); step++) begin
      rsf_ctl_path_t next[$];
      int index[string];

      foreach (paths[i]) begin
        for (int q = 0; q < TB_NUM_PLANES; q++) begin
          rsf_ctl_arrival_t arrival;
          bit blocked = 0;
          int quiet_kind;

          if (paths[i].taken[q] >= by_plane[q].size()) continue;
          arrival = by_plane[q][paths[i].taken[q]];

          // A cell from another plane that finished a whole window earlier goes first
          for (int r = 0; r < TB_NUM_PLANES; r++)
            if (r != q && paths[i].taken[r] < by_plane[r].size() &&
                arrival.start - by_plane[r][paths[i].taken[r]].start >= ORDER_WINDOW)
              blocked = 1;
          if (blocked) continue;

          // A cell that must be judged in the quiet period cannot follow one judged after it
          quiet_kind = quiet_class(arrival.start, quiet_end);
          if (!paths[i].quiet && quiet_kind == 0) continue;
          for (int quiet_now = 0; quiet_now < 2; quiet_now++) begin
            rsf_ctl_path_t path = paths[i];
            bit may_hold = 0;
            bit must_hold = 0;

            if (quiet_kind == 0 && quiet_now == 0) continue;
            if ((quiet_kind == 1 || !paths[i].quiet) && quiet_now == 1) continue;
            path.taken[q]++;
            path.quiet = quiet_now;

            if (path.tracked >= 0 && path.change >= 0 && arrival.restart != path.restart &&
                arrival.start - path.change < hold_long) begin
              may_hold  = 1;
              must_hold = arrival.start - path.change <= hold_short;
            end

            // Held off
            if (may_hold) begin
              rsf_ctl_path_t held = path;
              if (arrival.restart || !quiet_now) begin
                held.low++;
                held.high++;
              end
              add_path(next, index, held, by_plane);
              if (must_hold) continue;
            end

            // Judged, unless a quiet receiver drops it uncounted
            if (!quiet_now || arrival.restart) begin
              if (!arrival.restart && !ahead(arrival.seq, path.tracked)) begin
                path.low++;
                path.high++;
              end else begin
                if (path.tracked >= 0 && arrival.restart != path.restart) path.change = arrival.start;
                path.restart = arrival.restart;
                path.tracked = arrival.seq;
              end
            end
            add_path(next, index, path, by_plane);
          end
        end
      end
      paths = next;
    end

    low  = paths.size() != 0 ? paths[0].low : 0;
    high = low;
    foreach (paths[i]) begin
      if (paths[i].low < low) low = paths[i].low;
      if (paths[i].high > high) high = paths[i].high;
    end
  endfunction

  // Forgets what can no longer matter, so that orders that differ only there are merged
  function void add_path(ref rsf_ctl_path_t next[$], ref int index[string],
                         input rsf_ctl_path_t path,
                         const ref rsf_ctl_arrival_t by_plane[TB_NUM_PLANES][$]);
    longint earliest = -1;
    string key;

    for (int p = 0; p < TB_NUM_PLANES; p++)
      if (path.taken[p] < by_plane[p].size() &&
          (earliest < 0 || by_plane[p][path.taken[p]].start < earliest))
        earliest = by_plane[p][path.taken[p]].start;
    if (earliest < 0 || earliest - path.change >= 9 * tick + ORDER_WINDOW) path.change = -1;

    key = path_key(path);
    if (index.exists(key)) begin
      int i = index[key];
      if (path.low < next[i].low) next[i].low = path.low;
      if (path.high > next[i].high) next[i].high = path.high;
    end else begin
      index[key] = next.size();
      next.push_back(path);
    end
  endfunction

  // The receiver's quiet period ends once, for every peer alike, somewhere in quiet_from to
  // quiet_until. Each end is tried that puts a cell in another class, and the peers are summed
  // per end.
  function void range(const ref rsf_ctl_arrival_t cells[RSF_NUM_EP][$], input longint quiet_from,
                      input longint quiet_until, output int low, output int high,
                      output int peer_low[RSF_NUM_EP], output int peer_high[RSF_NUM_EP]);
    longint ends[$];
    bit found = 0;

    // Candidate ends
    ends.push_back(quiet_from);
    foreach (cells[peer])
      foreach (cells[peer][i]) begin
        longint boundary[2];
        boundary[0] = cells[peer][i].start + 1;
        boundary[1] = cells[peer][i].start + RSF_CELL_BEATS + ORDER_WINDOW;
        foreach (boundary[k]) if (boundary[k] > quiet_from && boundary[k] <= quiet_until) ends.push_back(boundary[k]);
      end
    ends.sort();

    foreach (peer_low[peer]) begin
      peer_low[peer]  = 0;
      peer_high[peer] = 0;
    end
    low  = 0;
    high = 0;
    foreach (ends[e]) begin
      int sum_low = 0;
      int sum_high = 0;
      int each_low[RSF_NUM_EP];
      int each_high[RSF_NUM_EP];
      if (e > 0 && ends[e] == ends[e-1]) continue;
      foreach (cells[peer]) begin
        string key = $sformatf("%0d:", peer);
        foreach (cells[peer][i])
          if (cells[peer][i].start + RSF_CELL_BEATS + ORDER_WINDOW > quiet_from &&
              cells[peer][i].start < quiet_until)
            key = {key, $sformatf("%0d", quiet_class(cells[peer][i].start, ends[e]))};
        if (!cached_low.exists(key)) begin
          int one_low, one_high;
          peer_range(cells[peer], ends[e], one_low, one_high);
          cached_low[key]  = one_low;
          cached_high[key] = one_high;
        end
        each_low[peer] = cached_low[key];
        each_high[peer] = cached_high[key];
        sum_low += each_low[peer];
        sum_high += each_high[peer];
      end
      foreach (each_low[peer]) begin
        if (!found || each_low[peer] < peer_low[peer]) peer_low[peer] = each_low[peer];
        if (!found || each_high[peer] > peer_high[peer]) peer_high[peer] = each_high[peer];
      end
      if (!found || sum_low < low) low = sum_low;
      if (!found || sum_high > high) high = sum_high;
      found = 1;
    end
    cached_low.delete();
    cached_high.delete();
  endfunction
endclass
