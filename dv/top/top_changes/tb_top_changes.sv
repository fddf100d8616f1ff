// The endpoint count shrinks and the plane mask narrows while traffic flows

module tb_top_changes;
  import rsf_tb_pkg::*;

  localparam int REMOVED = 3;
  localparam bit [15:0] KEPT = 16'h7;
  localparam bit [3:0] NARROW = 4'h7;
  localparam int EDGE_MARGIN = 40;
  localparam int SETTLE = 256;

  initial if (tb_top.h.selected("top_changes")) begin
    longint boundary;
    longint count_boundary;
    longint cells_at[TB_NUM_PLANES];
    int counts[RSF_NUM_DROPS];
    int resync_grants_base[TB_NUM_EP];

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 800_000;
    tb_top.h.bring_up();
    for (int e = 0; e < TB_NUM_EP; e++) resync_grants_base[e] = tb_top.h.model.resync_grants_from[e];
    for (int e = 0; e < TB_NUM_EP; e++)
    if (e != REMOVED) tb_top.h.queue_random(e, 120, RSF_MIN_PKT_BYTES, 1500, 16'hF, 4'hF);
    tb_top.h.queue_random(REMOVED, 30, RSF_MIN_PKT_BYTES, 1500, 16'hF, 4'hF);
    tb_top.h.wait_cycles(2_000);
    while (!tb_top.h.drv[REMOVED].idle()) tb_top.h.wait_cycles(64);

    // The removed endpoint's host stops, so packets for it are still queued at the change
    tb_top.h.mon[REMOVED].ready_pct = 0;
    for (int e = 0; e < TB_NUM_EP; e++)
    if (KEPT[e]) tb_top.h.queue_random(e, 12, 1024, 1500, 16'h1 << REMOVED, 4'hF);
    tb_top.h.wait_cycles(3_000);

    // Everything still queued for the removed endpoint may go, and its own traffic is refused
    tb_top.h.model.ep_dead[REMOVED] = 1;
    foreach (tb_top.h.model.pending[f])
    foreach (tb_top.h.model.pending[f][i]) begin
      automatic rsf_packet p = tb_top.h.model.pending[f][i];
      if (p.src == REMOVED || p.dst == REMOVED) begin
        p.may_lose = 1;
        p.loss_reason = "endpoint removed";
      end
    end
    for (int e = 0; e < TB_NUM_EP; e++) begin
      if (!KEPT[e]) continue;
      tb_top.h.model.free_mask[e][RSF_DROP_ING_FLUSH] = 1;
      tb_top.h.model.free_mask[e][RSF_DROP_ING_DEST] = 1;
      tb_top.h.model.free_mask[e][RSF_DROP_RX_SRC_DISABLED] = 1;
    end
    for (int p = 0; p < TB_NUM_PLANES; p++) tb_top.h.plane[p].log_out = 1;
    while (tb_top.h.pulse.next_pulse - tb_top.h.cycle < 600) tb_top.h.wait_cycles(16);
    fork
      begin
        automatic longint pulses = tb_top.h.pulse.count;
        while (tb_top.h.pulse.count == pulses) tb_top.h.wait_cycles(1);
        for (int e = 0; e < TB_NUM_EP; e++) if (KEPT[e]) tb_top.h.model.src_refused[e][REMOVED] = 1;
      end
    join_none
    // Own process for the commits, because their wait fork would also wait for the watcher above
    fork
      tb_top.h.commit_all(KEPT, RSF_REG_EP_COUNT, REMOVED, RSF_REG_ACT_EP_COUNT, count_boundary);
    join

    // The removed endpoint still counts four and spends the credit it holds
    for (int e = 0; e < TB_NUM_EP; e++)
    if (KEPT[e])
      for (int n = 0; n < 4; n++) begin
        automatic rsf_packet p = tb_top.h.drv[REMOVED].send(e, n, RSF_MIN_PKT_BYTES);
        p.may_lose = 1;
        p.loss_reason = "source disabled";
      end
    tb_top.h.wait_cycles(6_000);

    // Narrower plane mask among the remaining endpoints
    tb_top.h.commit_all(KEPT, RSF_REG_PLANE_MASK, NARROW, RSF_REG_ACT_PLANE_MASK, boundary);
    for (int e = 0; e < TB_NUM_EP; e++) if (KEPT[e]) tb_top.h.wait_planes(e, NARROW, 2_000);
    while (tb_top.h.cycle < boundary + SETTLE) tb_top.h.wait_cycles(1);
    for (int p = 0; p < TB_NUM_PLANES; p++) cells_at[p] = tb_top.h.plane[p].data_in_cells;
    for (int e = 0; e < TB_NUM_EP; e++)
    if (KEPT[e]) tb_top.h.queue_random(e, 40, RSF_MIN_PKT_BYTES, 1500, KEPT, 4'hF);
    tb_top.h.wait_quiescent(400_000, 2 * tb_top.h.cfg.refresh + 512);
    for (int p = 0; p < TB_NUM_PLANES; p++)
    if (!NARROW[p] && tb_top.h.plane[p].data_in_cells != cells_at[p])
      tb_top.h.sb.error($sformatf("masked plane %0d carried %0d data cells", p,
                                  tb_top.h.plane[p].data_in_cells - cells_at[p]));

    // Flushes and refusals against what the planes and the hosts saw
    for (int e = 0; e < TB_NUM_EP; e++) begin
      int flushed_least;
      int flushed_most;
      int dest_least;
      int dest_most;
      int refused_least;
      int refused_most;
      if (!KEPT[e]) continue;
      flushed_least = 0;
      flushed_most = 0;
      dest_least = 0;
      dest_most = 0;
      for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
        automatic int flow = rsf_flow(e, REMOVED, c);
        // A packet whose last beat comes after the count change never reaches its VOQ. The
        // ingress check refuses it as ING_DEST, once per packet, and it adds nothing to ING_FLUSH.
        foreach (tb_top.h.model.pending[flow][i]) begin
          automatic rsf_packet packet = tb_top.h.model.pending[flow][i];
          automatic bit before_change = packet.accept_time < count_boundary - EDGE_MARGIN;
          if (packet.accept_time >= count_boundary - EDGE_MARGIN) dest_most++;
          if (packet.accept_time >= count_boundary + EDGE_MARGIN) begin
            dest_least++;
            continue;
          end
          flushed_most += packet.num_cells();
          if (before_change && packet.pkt_no > tb_top.h.model.last_pkt[flow])
            flushed_least += packet.num_cells();
        end
      end
      // The removed endpoint keeps sending control cells until the end, and each is
      // refused, so the window opens at the count change and not at the mask change.
      refused_least = 0;
      refused_most = 0;
      for (int p = 0; p < TB_NUM_PLANES; p++)
      foreach (tb_top.h.plane[p].out_times[e][REMOVED][i]) begin
        automatic longint start = tb_top.h.plane[p].out_times[e][REMOVED][i];
        if (start >= count_boundary + EDGE_MARGIN) refused_least++;
        if (start >= count_boundary - EDGE_MARGIN) refused_most++;
      end
      tb_top.h.read_drops(e, counts);
      $display("ep%0d: ING_FLUSH %0d (%0d to %0d), ING_DEST %0d (%0d to %0d), RX_SRC_DISABLED %0d (%0d to %0d)",
               e, counts[RSF_DROP_ING_FLUSH], flushed_least, flushed_most,
               counts[RSF_DROP_ING_DEST], dest_least, dest_most,
               counts[RSF_DROP_RX_SRC_DISABLED], refused_least, refused_most);
      if (counts[RSF_DROP_ING_FLUSH] < flushed_least || counts[RSF_DROP_ING_FLUSH] > flushed_most)
        tb_top.h.sb.error($sformatf("ep%0d: ING_FLUSH %0d outside %0d to %0d", e,
                                    counts[RSF_DROP_ING_FLUSH], flushed_least, flushed_most));
      if (counts[RSF_DROP_ING_DEST] < dest_least || counts[RSF_DROP_ING_DEST] > dest_most)
        tb_top.h.sb.error($sformatf("ep%0d: ING_DEST %0d outside %0d to %0d", e,
                                    counts[RSF_DROP_ING_DEST], dest_least, dest_most));
      if (counts[RSF_DROP_RX_SRC_DISABLED] < refused_least ||
          counts[RSF_DROP_RX_SRC_DISABLED] > refused_most)
        tb_top.h.sb.error($sformatf("ep%0d: RX_SRC_DISABLED %0d outside %0d to %0d", e,
                                    counts[RSF_DROP_RX_SRC_DISABLED], refused_least, refused_most));
    end

    // The removed endpoint's host stops, so its credit space fills and it may reclaim idle
    // credit with resyncs. Only the kept endpoints must stay free of syncs.
    tb_top.h.final_checks(1, 0);
    for (int e = 0; e < TB_NUM_EP; e++) begin
      bit [31:0] value;
      if (!KEPT[e]) continue;
      tb_top.h.read_reg(e, RSF_REG_RESYNC_CNT, value);
      if (value != tb_top.h.resync_base[e])
        tb_top.h.sb.error($sformatf("ep%0d: %0d syncs after start-up with no reset", e,
                                    value - tb_top.h.resync_base[e]));
      if (tb_top.h.model.resync_grants_from[e] != resync_grants_base[e])
        tb_top.h.sb.error($sformatf("ep%0d sent %0d grants with resync after start-up", e,
                                    tb_top.h.model.resync_grants_from[e] - resync_grants_base[e]));
    end
    $display("ep%0d sent %0d grants with resync after start-up", REMOVED,
             tb_top.h.model.resync_grants_from[REMOVED] - resync_grants_base[REMOVED]);
    tb_top.h.finish("top_changes");
  end
endmodule
