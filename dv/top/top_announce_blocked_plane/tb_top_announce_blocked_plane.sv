// Announcements and control cells of one endpoint while a plane cannot carry them

module tb_top_announce_blocked_plane;
  import rsf_tb_pkg::*;

  localparam int VICTIM = 2;
  localparam int RESET_CYCLES = 40;
  localparam int ACT_MARGIN = 64;
  localparam int QUEUE_DEPTH = 8;
  localparam int POLL = 8;
  localparam int UP_LIMIT = 20_000;
  localparam int MASK_ROUNDS = 8;
  localparam int PEER_KA_TIMEOUT = RSF_DEF_KA_TIMEOUT;
  localparam int SLOT = RSF_SLOT_CYCLES;

  // The victim runs REFRESH in this range and its peers run PEER_REFRESH_EXTRA more. The peers
  // hear nothing from the victim for about 1,900 cycles of a healthy restart (reset, four
  // keepalives back, first announcement and its transit), which must stay short of the four
  // refresh periods after which a peer may count it lost.
  localparam int REFRESH_MIN = 420;
  localparam int REFRESH_MAX = 480;
  localparam int PEER_REFRESH_EXTRA = 200;
  localparam int VICTIM_KA_PERIOD = 128;
  localparam int VICTIM_KA_TIMEOUT = 2_560;

  // A transmitter counts as waiting for a link credit after this long without one
  localparam int CREDIT_WAIT = 64;

  // Longest gap between control cells to one peer is REFRESH plus this. Refresh ticks come every
  // REFRESH - 63 cycles. After a tick the cell already offered may wait behind data for seven
  // slots and leave in the eighth, the peer's own cell must be 32 cycles after its last one, the
  // three owed cells each take the next slot of their plane, and an offer on a plane that has
  // just begun to wait for a link credit moves after CREDIT_WAIT to the next slot of another.
  localparam int REFRESH_MARGIN = -63 + 8 * SLOT + 32 + 3 * SLOT + CREDIT_WAIT + SLOT;

  // With three peers a peer gets one announcement in every 64-cycle round, and the round's three
  // leave within S = 18 * (3 + 1) = 72 cycles of its start, so two of them are at most 64 + 72
  // apart on healthy planes. A blocked plane adds the credit wait and the move to the next slot of
  // another plane.
  localparam int ANN_SPACING = 64 + 72 + CREDIT_WAIT + SLOT;

  // Polled register values are late by up to one poll and an APB read
  localparam int QUIET_SLACK = 2 * POLL + 16;

  // A control cell of one peer is judged within 72 cycles of its last beat, as cells finishing
  // that far apart on different planes keep their order. A cell chosen just before that starts
  // five cycles later, as the choice is made in the cycle before the slot and beat 0 follows
  // four cycles into it.
  localparam int ACCEPT_GRACE = 72 + 5;

  // A two-cell receive buffer holds cells that ended up to 2 * (18 + 14) cycles before the plane
  // goes down, since the credit for a cell leaves within 14 cycles of its last beat
  localparam int DOWN_LEAD = 2 * (RSF_CELL_BEATS + 14);

  // The hold on the peer's control cells starts this long before its plane can go down
  localparam int HOLD_LEAD = 200;

  // Time allowed for the peers' packets to the victim to drain before the receive mask rounds
  localparam int DRAIN_LIMIT = 4_000;

  // Plane latency in the receive mask rounds. With the short transit and no data toward the
  // victim, the new mask that a round releases reaches the victim within about 40 cycles, before
  // its next control cell to the peer, which is at least 32 cycles behind the last.
  localparam int MASK_LAT_MIN = 20;
  localparam int MASK_LAT_MAX = 40;

  int refresh;
  int bound;
  bit watching;
  bit restarting;

  // Control cells of the victim to each peer, from the plane inputs
  longint last_ctrl[TB_NUM_EP];
  int last_plane[TB_NUM_EP];
  int ctrl_count[TB_NUM_EP];
  longint widest_gap[TB_NUM_EP];
  longint widest_end[TB_NUM_EP];
  longint last_any = -1;
  longint widest_any;
  longint widest_any_end;
  int gap_errors;
  int down_losses;

  // Announcements of the restart
  longint ann_from = -1;
  longint ann_to = -1;
  longint last_ann[TB_NUM_EP];
  int ann_count[TB_NUM_EP];
  bit ann_late[TB_NUM_EP];
  longint last_ann_any = -1;
  longint first_normal[TB_NUM_EP];
  longint restart_release = -1;

  // Receive mask case
  int mask_peer = -1;
  int mask_plane = -1;
  longint mask_seen = -1;
  longint mask_until = -1;
  int mask_plane_cells;
  longint last_from_peer[TB_NUM_EP];
  longint peer_starts[$];
  int peer_planes[$];
  int reached_rounds;

  // Planes of consecutive control cells to one peer before the restart
  bit rotation_watch;
  int rotation_pairs;
  int rotation_steps;

  // Credit cells of the round's peer entering the dropped plane before the peer takes it down
  int source_plane = -1;
  int source_losses;

  int rx_beat[TB_NUM_PLANES];
  bit [63:0] rx_hdr[TB_NUM_PLANES];
  bit [RSF_CELL_BITS-1:0] rx_payload[TB_NUM_PLANES];

  `include "rsf_restart_flush.svh"

  function automatic void reset_marks(longint at);
    for (int k = 0; k < TB_NUM_EP; k++) last_ctrl[k] = at;
    if (last_any < 0 || restarting) last_any = at;
    restarting = 0;
  endfunction

  function automatic void note_ctrl(int dst, int plane, bit announce, longint start);
    longint gap;
    if (restarting) reset_marks(start);
    gap = start - last_ctrl[dst];
    if (gap > widest_gap[dst]) begin
      widest_gap[dst] = gap;
      widest_end[dst] = start;
    end
    // With every plane in both receive masks the next cell to a peer takes the next plane
    if (rotation_watch && !announce && ctrl_count[dst] > 0) begin
      rotation_pairs++;
      if (plane == (last_plane[dst] + 1) % TB_NUM_PLANES) rotation_steps++;
      else if (rotation_pairs - rotation_steps <= 5)
        tb_top.h.sb.error($sformatf(
            "ep%0d: control cell to ep%0d on plane %0d in cycle %0d, after one on plane %0d",
            VICTIM, dst, plane, start, last_plane[dst]));
    end

    if (gap > bound) begin
      gap_errors++;
      tb_top.h.sb.error($sformatf(
          "ep%0d sent no control cell to ep%0d for %0d cycles (from cycle %0d to %0d), REFRESH %0d allows %0d",
          VICTIM, dst, gap, last_ctrl[dst], start, refresh, bound));
    end
    if (start - last_any > widest_any) begin
      widest_any = start - last_any;
      widest_any_end = start;
    end
    last_any = start;
    last_ctrl[dst] = start;
    last_plane[dst] = plane;
    ctrl_count[dst]++;

    if (announce) begin
      last_ann_any = start;
      if (ann_from >= 0 && start >= ann_from && start <= ann_to) begin
        if (start - last_ann[dst] > ANN_SPACING && !ann_late[dst]) begin
          ann_late[dst] = 1;
          tb_top.h.sb.error($sformatf(
              "ep%0d: announcements to ep%0d in cycles %0d and %0d while every plane is active, more than %0d apart",
              VICTIM, dst, last_ann[dst], start, ANN_SPACING));
        end
        last_ann[dst] = start;
        ann_count[dst]++;
      end
    end else if (restart_release >= 0 && first_normal[dst] < 0) first_normal[dst] = start;

    if (dst == mask_peer) begin
      peer_starts.push_back(start);
      peer_planes.push_back(plane);
    end
  endfunction

  // A cell of the victim toward the peer on the plane its receive mask has dropped
  function automatic void note_mask_plane(rsf_hdr_t h, int plane, longint start);
    if (h.dst != mask_peer || plane != mask_plane || mask_seen < 0) return;
    if (start <= mask_seen + ACCEPT_GRACE || (mask_until >= 0 && start > mask_until)) return;
    if (h.kind != RSF_KIND_CTRL && h.kind != RSF_KIND_CREDIT) return;
    mask_plane_cells++;
    if (mask_plane_cells <= 5)
      tb_top.h.sb.error($sformatf(
          "ep%0d started a kind %0d cell to ep%0d on plane %0d in cycle %0d, %0d cycles after a control cell without that plane in rx_mask reached it",
          VICTIM, h.kind, h.dst, plane, start, start - mask_seen));
  endfunction

  function automatic void received(int plane, longint now);
    rsf_hdr_t h = rsf_decode_hdr(rx_hdr[plane]);
    if (h.kind != RSF_KIND_CTRL || h.dst != VICTIM || h.src >= TB_NUM_EP || rx_payload[plane][RSF_CTL_CLOSE])
      return;
    last_from_peer[h.src] = now;
    if (h.src != mask_peer || mask_seen >= 0 || mask_plane < 0) return;
    if (!rx_payload[plane][RSF_CTL_RXMASK_LO+mask_plane]) mask_seen = now;
  endfunction

  always @(posedge tb_top.h.clk)
    if (watching) begin
      automatic longint now = tb_top.h.cycle;
      rsf_cell cells[$];
      longint starts[$];

      if (source_plane >= 0) mark_source_cells();

      tb_top.h.take_sent(VICTIM, cells, starts);
      foreach (cells[i]) begin
        automatic rsf_hdr_t h = rsf_decode_hdr(cells[i].hdr);
        note_mask_plane(h, cells[i].in_plane, starts[i]);
        if (h.kind == RSF_KIND_CTRL && !cells[i].payload[RSF_CTL_CLOSE] && h.dst < TB_NUM_EP &&
            h.dst != VICTIM)
          note_ctrl(h.dst, cells[i].in_plane, cells[i].payload[RSF_CTL_RESTART], starts[i]);
      end

      for (int p = 0; p < TB_NUM_PLANES; p++) begin
        if (tb_top.h.pl_rx_valid[VICTIM][p] === 1'b1) begin
          automatic bit [31:0] word = tb_top.h.pl_rx_data[VICTIM][RSF_LINK_W*p+:RSF_LINK_W];
          if (rx_beat[p] < RSF_HDR_BEATS) rx_hdr[p][32*(1-rx_beat[p])+:32] = word;
          else rx_payload[p][32*(rx_beat[p]-RSF_HDR_BEATS)+:32] = word;
          rx_beat[p]++;
          if (rx_beat[p] == RSF_CELL_BEATS) begin
            rx_beat[p] = 0;
            received(p, now);
          end
        end else rx_beat[p] = 0;
      end

      // A peer that hears nothing at all must still be caught before the end
      if (ann_from >= 0 && now <= ann_to)
        for (int k = 0; k < TB_NUM_EP; k++)
        if (k != VICTIM && !ann_late[k] && now - last_ann[k] > ANN_SPACING) begin
          ann_late[k] = 1;
          tb_top.h.sb.error($sformatf(
              "ep%0d: no announcement to ep%0d from cycle %0d to %0d while every plane is active",
              VICTIM, k, last_ann[k], now));
        end
    end

  task automatic read_status(int ep, output bit [31:0] status);
    tb_top.h.read_reg(ep, RSF_REG_STATUS, status);
  endtask

  // Reset, then a restart whose plane `blocked` stops taking cells from the victim once every
  // plane is active. The link returns no credit until the victim takes the plane down.
  task automatic restart_blocked(int blocked, output longint hold_at, output longint spent_at,
                                 output longint down_at);
    bit [31:0] status;
    longint reset_cycle;
    longint release_cycle;
    longint first_active = -1;
    longint all_active = -1;
    longint quiet_end = -1;
    longint start;

    hold_at = -1;
    spent_at = -1;
    down_at = -1;
    reset_cycle = tb_top.h.cycle;
    tb_top.h.reset_endpoint(VICTIM, RESET_CYCLES, release_cycle);

    // Set only once the reset holds, so that no cell of the old life becomes the new reference
    restarting = 1;
    restart_release = release_cycle;

    fork
      tb_top.h.track_restart(VICTIM, reset_cycle, ACT_MARGIN, 100_000);
      begin
        while (tb_top.h.cycle < release_cycle) tb_top.h.wait_cycles(1);
        tb_top.h.configure(VICTIM, tb_top.h.cfg.plane_mask);
        tb_top.h.write_reg(VICTIM, RSF_REG_REFRESH, refresh);
        tb_top.h.write_reg(VICTIM, RSF_REG_KA_PERIOD, VICTIM_KA_PERIOD);
        tb_top.h.write_reg(VICTIM, RSF_REG_KA_TIMEOUT, VICTIM_KA_TIMEOUT);
        tb_top.h.enable(VICTIM);
        start = tb_top.h.cycle;

        // The quiet period counts from the first active plane
        do begin
          tb_top.h.wait_cycles(POLL);
          read_status(VICTIM, status);
        end while (status[RSF_STATUS_PLANE_ACT_HI:RSF_STATUS_PLANE_ACT_LO] == 0 &&
                   tb_top.h.cycle - start < UP_LIMIT);
        first_active = tb_top.h.cycle;
        if (restarting) reset_marks(first_active);

        while (status[RSF_STATUS_PLANE_ACT_HI:RSF_STATUS_PLANE_ACT_LO] != 4'hF &&
               status[RSF_STATUS_QUIET] && tb_top.h.cycle - start < UP_LIMIT) begin
          tb_top.h.wait_cycles(POLL);
          read_status(VICTIM, status);
        end
        all_active = tb_top.h.cycle;
        if (status[RSF_STATUS_PLANE_ACT_HI:RSF_STATUS_PLANE_ACT_LO] != 4'hF || !status[RSF_STATUS_QUIET])
          tb_top.h.sb.error($sformatf(
              "ep%0d: STATUS %08x at cycle %0d, so the quiet period never had every plane active",
              VICTIM, status, all_active));
        else begin
          tb_top.h.plane[blocked].credit_hold[VICTIM] = 1;
          hold_at = tb_top.h.cycle;
          for (int k = 0; k < TB_NUM_EP; k++) last_ann[k] = all_active;
          ann_to = first_active - QUIET_SLACK + RSF_DEF_QUIET - ANN_SPACING;
          ann_from = all_active;
        end
        $display("ep%0d: first plane active by cycle %0d, all four by %0d, plane %0d takes nothing from cycle %0d",
                 VICTIM, first_active, all_active, blocked, hold_at);

        start = tb_top.h.cycle;
        while (tb_top.h.plane[blocked].in_credit[VICTIM] != 0 && tb_top.h.cycle - start < UP_LIMIT)
          tb_top.h.wait_cycles(1);
        spent_at = tb_top.h.cycle;

        while (status[RSF_STATUS_QUIET] && tb_top.h.cycle - first_active < UP_LIMIT) begin
          tb_top.h.wait_cycles(POLL);
          read_status(VICTIM, status);
        end
        quiet_end = tb_top.h.cycle;
        $display("ep%0d: quiet period over by cycle %0d, %0d cycles after the first active plane (QUIET %0d)",
                 VICTIM, quiet_end, quiet_end - first_active, RSF_DEF_QUIET);
        if (quiet_end - first_active > RSF_DEF_QUIET + QUIET_SLACK ||
            quiet_end - first_active < RSF_DEF_QUIET - QUIET_SLACK)
          tb_top.h.sb.error($sformatf(
              "ep%0d: quiet period ended %0d cycles after the first plane was active, QUIET is %0d",
              VICTIM, quiet_end - first_active, RSF_DEF_QUIET));

        // The plane must stay up for KA_TIMEOUT after the last credit was spent. The losses at its
        // down are marked a poll and an APB read ahead of DOWN_LEAD.
        tb_top.h.wait_plane_up(VICTIM, blocked, 0,
                               spent_at + VICTIM_KA_TIMEOUT - DOWN_LEAD - QUIET_SLACK - tb_top.h.cycle,
                               POLL, down_at);
        if (down_at >= 0)
          tb_top.h.sb.error($sformatf(
              "ep%0d: plane %0d down by cycle %0d, %0d cycles after its link credit ran out (KA_TIMEOUT %0d)",
              VICTIM, blocked, down_at, down_at - spent_at, VICTIM_KA_TIMEOUT));
        expect_down_losses(blocked);

        if (down_at < 0)
          tb_top.h.wait_plane_up(VICTIM, blocked, 0, 2 * VICTIM_KA_TIMEOUT, POLL, down_at);
        if (down_at < 0) tb_top.h.sb.error($sformatf(
            "ep%0d: plane %0d still up %0d cycles after it stopped returning link credit",
            VICTIM, blocked, tb_top.h.cycle - hold_at));
        tb_top.h.plane[blocked].credit_hold[VICTIM] = 0;
        tb_top.h.wait_planes(VICTIM, 4'hF, UP_LIMIT);
        tb_top.h.plane[blocked].held_down[VICTIM] = 0;
        $display("ep%0d: %0d credit cells toward it on plane %0d may be lost at the plane's down",
                 VICTIM, down_losses + tb_top.h.plane[blocked].unsure_cells, blocked);
      end
    join
    allow_flush(VICTIM);
  endtask

  // When the victim takes the plane down its receive buffer is flushed, and the cells that peers
  // send on the plane until they hear its new receive mask arrive at a down plane. Every credit
  // cell toward it then in the plane, and every one that enters until the plane is back, may be
  // lost.
  function automatic void expect_down_losses(int p);
    rsf_cell cells[$] = tb_top.h.plane[p].out_queue[VICTIM];
    if (tb_top.h.plane[p].out_cell[VICTIM] != null) cells.push_back(tb_top.h.plane[p].out_cell[VICTIM]);
    foreach (cells[i])
    if (cells[i].hdr[RSF_HDR_KIND_HI:RSF_HDR_KIND_LO] == RSF_KIND_CREDIT) begin
      tb_top.h.sb.link_unsure(p, cells[i]);
      down_losses++;
    end
    tb_top.h.plane[p].held_down[VICTIM] = 1;
  endfunction

  // The peer's cells on the plane it takes down may be skipped by their windows, because the
  // control cell that drops the plane from its tx_mask can overtake them. Cells from the peer
  // queued there when the watch starts, and every one that enters until the down, may be lost.
  function automatic void mark_unsure(int p, rsf_cell item);
    if (item.hdr[RSF_HDR_KIND_HI:RSF_HDR_KIND_LO] != RSF_KIND_CREDIT) return;
    tb_top.h.sb.link_unsure(p, item);
    source_losses++;
  endfunction

  function automatic void watch_source(int peer, int p);
    source_plane = p;
    for (int e = 0; e < TB_NUM_EP; e++)
      foreach (tb_top.h.plane[p].out_queue[e][i])
      if (tb_top.h.plane[p].out_queue[e][i].hdr[RSF_HDR_SRC_HI:RSF_HDR_SRC_LO] == peer)
        mark_unsure(p, tb_top.h.plane[p].out_queue[e][i]);
    tb_top.h.plane[p].in_log[peer].delete();
    tb_top.h.plane[p].in_log_start[peer].delete();
    tb_top.h.plane[p].log_in[peer] = 1;
  endfunction

  function automatic void mark_source_cells();
    int p = source_plane;
    while (tb_top.h.plane[p].in_log[mask_peer].size() != 0) begin
      mark_unsure(p, tb_top.h.plane[p].in_log[mask_peer].pop_front());
      void'(tb_top.h.plane[p].in_log_start[mask_peer].pop_front());
    end
  endfunction

  function automatic void end_source_watch(int peer);
    mark_source_cells();
    tb_top.h.plane[source_plane].log_in[peer] = 0;
    source_plane = -1;
  endfunction

  // Packets from the peers to the victim delivered, or the limit reached
  task automatic wait_drained();
    longint start = tb_top.h.cycle;
    int waiting;
    do begin
      tb_top.h.wait_cycles(64);
      waiting = 0;
      for (int e = 0; e < TB_NUM_EP; e++)
        for (int c = 0; c < RSF_NUM_CLASSES; c++)
        if (e != VICTIM) waiting += tb_top.h.model.pending[rsf_flow(e, VICTIM, c)].size();
    end while (waiting != 0 && tb_top.h.cycle - start < DRAIN_LIMIT);
    $display("ep%0d: %0d packets from its peers not delivered %0d cycles after they stopped sending to it",
             VICTIM, waiting, tb_top.h.cycle - start);
  endtask

  // Every endpoint loaded as by keep_loaded, but the peers send nothing to the victim, so that
  // no queue toward it builds up in the planes
  task automatic load_from_victim();
    bit [15:0] others = 16'hF & ~(16'h1 << VICTIM);
    while (tb_top.h.load_on) begin
      for (int e = 0; e < TB_NUM_EP; e++)
        tb_top.h.top_up(e, QUEUE_DEPTH, RSF_MIN_PKT_BYTES, 1500, e == VICTIM ? 16'hF : others, 4'hF);
      tb_top.h.wait_cycles(64);
    end
  endtask

  // Newest control cell from the peer held in any plane, the one release_ctrl lets through
  function automatic rsf_cell newest_held(int peer);
    int newest = -1;
    for (int q = 0; q < TB_NUM_PLANES; q++)
    if (tb_top.h.plane[q].ctrl_held_last[peer][VICTIM] != null &&
        (newest < 0 || tb_top.h.plane[q].ctrl_held_start[peer][VICTIM] >
                       tb_top.h.plane[newest].ctrl_held_start[peer][VICTIM]))
      newest = q;
    return newest < 0 ? null : tb_top.h.plane[newest].ctrl_held_last[peer][VICTIM];
  endfunction

  // Plane p delivers nothing to the peer, while link credits keep flowing both ways, so only its
  // receive side goes silent. The peer's control cells are held in the planes until one without p
  // in rx_mask is among them. It is let through as soon as the victim's control cell to the peer
  // on the plane before p has entered its plane, so that the next one is due on p.
  task automatic mask_round(int round, int peer, int p);
    int previous = (p + TB_NUM_PLANES - 1) % TB_NUM_PLANES;
    int count;
    int before_plane = -1;
    int after_plane = -1;
    longint before_start = -1;
    longint after_start = -1;
    longint mute_time;
    longint down_at;
    longint up_at;
    longint hold_at;
    longint new_mask_at = -1;
    longint release_time;
    longint silence;
    rsf_cell held;
    bit due;
    bit reached;

    // The victim counts the peer lost after six silent refresh ticks, so the hold ends within
    // four tick periods of the last control cell from the peer, leaving one for the transit of
    // the released cell
    longint hold_max = 4 * (refresh - 63);

    mask_peer = peer;
    mask_plane = p;
    mask_seen = -1;
    mask_until = -1;
    peer_starts.delete();
    peer_planes.delete();

    mute_time = tb_top.h.cycle;
    tb_top.h.plane[p].out_mute[peer] = 1;
    tb_top.h.wait_cycles(PEER_KA_TIMEOUT - HOLD_LEAD);
    tb_top.h.hold_ctrl(peer, VICTIM);
    hold_at = tb_top.h.cycle;
    watch_source(peer, p);
    tb_top.h.wait_plane_up(peer, p, 0, 2 * PEER_KA_TIMEOUT, POLL, down_at);
    if (down_at < 0)
      tb_top.h.sb.error($sformatf("round %0d: plane %0d still up at ep%0d %0d cycles after it went silent",
                                  round, p, peer, tb_top.h.cycle - mute_time));

    // A cell started just before the down finishes entering the plane one cell time later
    tb_top.h.wait_cycles(2 * RSF_CELL_BEATS);
    end_source_watch(peer);

    // New mask of the peer held
    do begin
      tb_top.h.wait_cycles(1);
      held = newest_held(peer);
    end while ((held == null || held.payload[RSF_CTL_RXMASK_LO+p]) &&
               tb_top.h.cycle - last_from_peer[peer] < hold_max);
    if (held != null && !held.payload[RSF_CTL_RXMASK_LO+p]) new_mask_at = tb_top.h.cycle;

    // The rotation puts the cell after one on the plane before p on p
    count = ctrl_count[peer];
    due = 0;
    while (!due && new_mask_at >= 0 && tb_top.h.cycle - last_from_peer[peer] < hold_max) begin
      tb_top.h.wait_cycles(1);
      due = ctrl_count[peer] != count && last_plane[peer] == previous;
      count = ctrl_count[peer];
    end
    silence = tb_top.h.cycle - last_from_peer[peer];
    tb_top.h.release_ctrl(peer, VICTIM);
    release_time = tb_top.h.cycle;

    tb_top.h.wait_cycles(2 * refresh);
    if (mask_seen < 0)
      tb_top.h.sb.error($sformatf("round %0d: no control cell from ep%0d without plane %0d in rx_mask reached ep%0d",
                                  round, peer, p, VICTIM));
    $display("round %0d: plane %0d delivers nothing to ep%0d from cycle %0d, down there by %0d, control cells to ep%0d held from %0d, one without plane %0d in rx_mask held by %0d, released at %0d and at ep%0d by %0d",
             round, p, peer, mute_time, down_at, VICTIM, hold_at, p, new_mask_at, release_time,
             VICTIM, mask_seen);
    $display("round %0d: ep%0d heard nothing from ep%0d for %0d cycles before the release", round,
             VICTIM, peer, silence);

    // The victim's last control cell to the peer that started before the new mask arrived
    foreach (peer_starts[i])
      if (peer_starts[i] <= mask_seen) begin
        before_plane = peer_planes[i];
        before_start = peer_starts[i];
      end else if (after_start < 0) begin
        after_plane = peer_planes[i];
        after_start = peer_starts[i];
      end

    // A cell that starts on p within the grace may have been loaded before the mask was applied
    reached = mask_seen >= 0 && before_plane == previous &&
              !(after_plane == p && after_start <= mask_seen + ACCEPT_GRACE);
    if (reached) reached_rounds++;
    $display("round %0d: ep%0d's control cells to ep%0d started at %0d on plane %0d before the new mask and at %0d on plane %0d after it; case %0s",
             round, VICTIM, peer, before_start, before_plane, after_start, after_plane,
             reached ? "reached" : "not reached");

    mask_until = tb_top.h.cycle;
    tb_top.h.plane[p].out_mute[peer] = 0;
    tb_top.h.wait_plane_up(peer, p, 1, 8 * PEER_KA_TIMEOUT, POLL, up_at);
    if (up_at < 0)
      tb_top.h.sb.error($sformatf("round %0d: plane %0d never came back at ep%0d", round, p, peer));
    mask_peer = -1;
    mask_plane = -1;
    tb_top.h.wait_cycles(2 * refresh);
  endtask

  initial if (tb_top.h.selected("top_announce_blocked_plane")) begin
    int blocked;
    int peer;
    longint hold_at;
    longint spent_at;
    longint down_at;
    bit [31:0] value;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 400_000;
    refresh = $urandom_range(REFRESH_MAX, REFRESH_MIN);
    bound = refresh + REFRESH_MARGIN;
    tb_top.h.cfg.refresh = refresh + PEER_REFRESH_EXTRA;
    for (int p = 0; p < TB_NUM_PLANES; p++) begin
      tb_top.h.plane[p].lat_min = 20;
      tb_top.h.plane[p].lat_max = 200;
    end
    tb_top.h.bring_up();
    for (int e = 0; e < TB_NUM_EP; e++)
      tb_top.h.write_reg(e, RSF_REG_REFRESH, e == VICTIM ? refresh : refresh + PEER_REFRESH_EXTRA);
    read_flush_base();
    fork
      tb_top.h.keep_loaded(16'hF, QUEUE_DEPTH, 4'hF);
    join_none

    // Gaps are measured once the refresh ticks of the old period are over
    tb_top.h.wait_cycles(RSF_DEF_REFRESH);
    for (int k = 0; k < TB_NUM_EP; k++) begin
      widest_gap[k] = 0;
      first_normal[k] = -1;
    end
    for (int p = 0; p < TB_NUM_PLANES; p++) tb_top.h.plane[p].log_in[VICTIM] = 1;
    reset_marks(tb_top.h.cycle);
    watching = 1;
    rotation_watch = 1;
    tb_top.h.wait_cycles($urandom_range(5_000, 3_000));
    rotation_watch = 0;
    $display("ep%0d: %0d of %0d control cells to a peer took the plane after that of the cell before",
             VICTIM, rotation_steps, rotation_pairs);

    // Case A: the restart with one transmit link taking nothing
    blocked = $urandom_range(TB_NUM_PLANES - 1);
    restart_blocked(blocked, hold_at, spent_at, down_at);
    $display("ep%0d: plane %0d had no link credit from cycle %0d until it went down by %0d, %0d cycles; last announcement at %0d",
             VICTIM, blocked, spent_at, down_at, down_at - spent_at, last_ann_any);
    $display("ep%0d: longest time without any control cell %0d cycles, ending at cycle %0d",
             VICTIM, widest_any, widest_any_end);
    tb_top.h.wait_cycles(2 * refresh);

    // Case B: a peer drops a plane from its receive mask while a cell to it is due there
    tb_top.h.load_on = 0;
    tb_top.h.wait_cycles(2 * 64);
    tb_top.h.load_on = 1;
    fork
      load_from_victim();
    join_none
    for (int p = 0; p < TB_NUM_PLANES; p++) begin
      tb_top.h.plane[p].lat_min = MASK_LAT_MIN;
      tb_top.h.plane[p].lat_max = MASK_LAT_MAX;
    end
    wait_drained();

    peer = $urandom_range(TB_NUM_EP - 1);
    for (int round = 0; round < MASK_ROUNDS; round++) begin
      do peer = (peer + 1) % TB_NUM_EP; while (peer == VICTIM);
      mask_round(round, peer, $urandom_range(TB_NUM_PLANES - 1));
    end
    $display("ep%0d: receive mask case reached in %0d of %0d rounds, %0d credit cells of the peers may be lost on the planes they took down",
             VICTIM, reached_rounds, MASK_ROUNDS, source_losses);
    if (reached_rounds == 0)
      tb_top.h.sb.error($sformatf("receive mask case reached in none of %0d rounds", MASK_ROUNDS));

    tb_top.h.load_on = 0;
    tb_top.h.wait_quiescent(300_000, 2 * refresh + 512);
    watching = 0;

    for (int k = 0; k < TB_NUM_EP; k++) begin
      if (k == VICTIM) continue;
      if (tb_top.h.cycle - last_ctrl[k] > bound)
        tb_top.h.sb.error($sformatf("ep%0d sent no control cell to ep%0d since cycle %0d",
                                    VICTIM, k, last_ctrl[k]));
      $display("ep%0d to ep%0d: longest control cell gap %0d cycles ending at cycle %0d (REFRESH %0d, bound %0d), %0d announcements while every plane was active, first normal cell after the restart at %0d",
               VICTIM, k, widest_gap[k], widest_end[k], refresh, bound, ann_count[k], first_normal[k]);
    end

    // A peer that counted the victim lost flushed what it held for it
    for (int e = 0; e < TB_NUM_EP; e++) begin
      tb_top.h.read_reg(e, RSF_REG_DROP_BASE + 16'(4 * RSF_DROP_ING_FLUSH), value);
      if (e == VICTIM ? value != 0 : value != flush_base[e])
        tb_top.h.sb.error($sformatf("ep%0d: ING_FLUSH grew by %0d, so it counted a peer lost",
                                    e, e == VICTIM ? value : value - flush_base[e]));
    end
    check_flush(VICTIM);
    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_announce_blocked_plane");
  end
endmodule
