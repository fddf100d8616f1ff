// A window holds 40 cells of complete packets behind host backpressure when its source resets, and they stay charged through the sync

module tb_top_sync_drain;
  import rsf_tb_pkg::*;

  localparam int SOURCE = 0;
  localparam int SINK = 1;
  localparam int SCHED_SOURCE = 2;
  localparam int FILLER = 3;
  localparam int SCHED_CLASS = 3;
  localparam int HELD_PACKETS = 5;
  localparam int HELD_BYTES = 512;
  localparam int DELAY = 4096;
  // Each pop and rest skips the plane 1 and 2 slots, so the calendar sends one cell per 72 cycles
  localparam int SCHED_GAP = 80;
  localparam int RESET_CYCLES = 40;
  localparam int ACT_MARGIN = 64;

  rsf_packet sched_packets[$];
  bit sched_running;

  // One single-cell scheduled packet every SCHED_GAP cycles; the host may drop any of them
  initial if (tb_top.h.selected("top_sync_drain")) begin
    wait (sched_running);
    while (sched_running) begin
      automatic rsf_packet p = tb_top.h.drv[SCHED_SOURCE].send(SINK, SCHED_CLASS, RSF_CELL_BYTES);
      p.may_lose = 1;
      p.loss_reason = "scheduled cell held off by the host";
      sched_packets.push_back(p);
      tb_top.h.wait_cycles(SCHED_GAP);
    end
  end

  initial if (tb_top.h.selected("top_sync_drain")) begin
    longint arrived;
    longint reset_cycle;
    longint release_cycle;
    int sched_lost;
    int counts[RSF_NUM_DROPS];
    int other_sched;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 900_000;
    tb_top.h.bring_up();
    tb_top.h.setup_sched(SCHED_SOURCE, SINK, SCHED_CLASS, 4'hF, DELAY);
    sched_running = 1;

    // Forty cells of complete packets wait in the sink behind its host
    tb_top.h.mon[SINK].ready_pct = 0;
    arrived = 0;
    for (int p = 0; p < TB_NUM_PLANES; p++) arrived += tb_top.h.plane[p].data_out[SINK][SOURCE];
    for (int n = 0; n < HELD_PACKETS; n++) void'(tb_top.h.drv[SOURCE].send(SINK, 0, HELD_BYTES));
    begin
      longint now_in;
      do begin
        tb_top.h.wait_cycles(32);
        now_in = 0;
        for (int p = 0; p < TB_NUM_PLANES; p++) now_in += tb_top.h.plane[p].data_out[SINK][SOURCE];
      end while (now_in - arrived < HELD_PACKETS * HELD_BYTES / RSF_CELL_BYTES && tb_top.h.cycle < 200_000);
      tb_top.h.wait_cycles(256);
      $display("%0d cells from ep%0d held in ep%0d at cycle %0d", now_in - arrived, SOURCE, SINK,
               tb_top.h.cycle);
    end

    // The source resets while the filler and the restarted source ask for the whole credit space
    reset_cycle = tb_top.h.cycle;
    tb_top.h.reset_endpoint(SOURCE, RESET_CYCLES, release_cycle);
    tb_top.h.queue_random(FILLER, 120, RSF_MIN_PKT_BYTES, 1500, 16'h1 << SINK, 4'h7);
    fork
      tb_top.h.track_restart(SOURCE, reset_cycle, ACT_MARGIN, 100_000);
      begin
        tb_top.h.first_cycle_access(SOURCE, release_cycle, 4'h7);
        tb_top.h.rejoin(SOURCE);
        tb_top.h.queue_random(SOURCE, 60, RSF_MIN_PKT_BYTES, 1500, 16'h1 << SINK, 4'h7);
      end
    join

    // Backpressure lasts three refresh periods past the sync, then the host drains everything
    tb_top.h.wait_cycles(3 * tb_top.h.cfg.refresh);
    tb_top.h.mon[SINK].ready_pct = 100;
    tb_top.h.wait_cycles(2 * DELAY);
    sched_running = 0;

    tb_top.h.wait_quiescent(400_000, 2 * tb_top.h.cfg.refresh + 512);

    // Scheduled part: only host backpressure may drop a scheduled cell
    if (!tb_top.h.sched_seen())
      tb_top.h.sb.error("scheduled class not integrated: no scheduled cell entered a plane");
    sched_lost = 0;
    foreach (sched_packets[i]) if (sched_packets[i].deliver_time == 0) sched_lost++;
    tb_top.h.read_drops(SINK, counts);
    other_sched = 0;
    for (int r = RSF_DROP_SCHED_LATE; r <= RSF_DROP_SCHED_MISMATCH; r++) other_sched += counts[r];
    $display("scheduled packets: %0d sent, %0d not delivered, %0d dropped for host backpressure, %0d other scheduled drops",
             sched_packets.size(), sched_lost, counts[RSF_DROP_RSM_SCHED_BP], other_sched);
    if (other_sched != 0)
      tb_top.h.sb.error($sformatf("ep%0d dropped %0d scheduled cells for a reason other than the host", SINK,
                                  other_sched));
    if (sched_lost > counts[RSF_DROP_RSM_SCHED_BP])
      tb_top.h.sb.error($sformatf("%0d scheduled packets lost, %0d counted", sched_lost,
                                  counts[RSF_DROP_RSM_SCHED_BP]));
    tb_top.h.model.free_mask[SINK][RSF_DROP_RSM_SCHED_BP] = 1;

    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_sync_drain");
  end
endmodule
