// CTRL.ENABLE of one endpoint is cleared under full load and set again after 7 to several hundred cycles

module tb_top_enable_gap;
  import rsf_tb_pkg::*;

  localparam int VICTIM = 0;
  localparam int SECOND = 2;
  localparam int SECOND_GAP = 9;
  localparam int PORT_DEPTH = 6;
  localparam int QUIET_LIMIT = 20_000;
  localparam int SETTLE_CYCLES = 500;

  // A flow asks for its sync at the next refresh after the restart, so the host ports may wait
  // up to a refresh period or two before they move again
  localparam int RECOVER_LIMIT = 3 * RSF_DEF_REFRESH;
  localparam bit [31:0] CTRL_DISABLED = 32'h1 << RSF_CTRL_FAIL_SILENT;
  localparam bit [31:0] CTRL_ENABLED = (32'h1 << RSF_CTRL_FAIL_SILENT) | (32'h1 << RSF_CTRL_ENABLE);

  // Disables, in the order they ran
  int gap_ep[$];
  int gap_cycles[$];
  int flush_delta[$];
  longint clear_at[$];

  // Packets that may go at a disable, with the disable that marked them
  rsf_packet marked[$];
  int marked_by[$];

  // Packets of the disabled endpoint that were started (on the links) or charged (the next one
  // of its flow) may be dropped whole. Toward it, the disable looks like a reset to its peers, so
  // a packet whose cells were already on the links may be lost too. Stale control, window and
  // reassembly drops around the restart are counted but not predicted, as after a reset.
  function automatic void mark(int ep, int index);
    for (int peer = 0; peer < TB_NUM_EP; peer++) begin
      if (peer == ep) continue;
      for (int r = RSF_DROP_CTL_STALE; r < RSF_NUM_DROPS; r++) begin
        tb_top.h.model.free_mask[peer][r] = 1;
        tb_top.h.model.free_mask[ep][r] = 1;
      end
      tb_top.h.model.free_mask[ep][RSF_DROP_ING_FLUSH] = 1;
      for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
        int out_flow = rsf_flow(ep, peer, c);
        int in_flow = rsf_flow(peer, ep, c);
        foreach (tb_top.h.model.pending[out_flow][i]) begin
          rsf_packet p = tb_top.h.model.pending[out_flow][i];
          if (p.pkt_no <= tb_top.h.model.last_pkt[out_flow] + 1 && !p.may_lose && !p.must_lose) begin
            p.may_lose = 1;
            p.loss_reason = "started or charged at a disable";
            marked.push_back(p);
            marked_by.push_back(index);
          end
        end
        foreach (tb_top.h.model.pending[in_flow][i]) begin
          rsf_packet p = tb_top.h.model.pending[in_flow][i];
          if (p.pkt_no <= tb_top.h.model.last_pkt[in_flow] && !p.may_lose && !p.must_lose) begin
            p.may_lose = 1;
            p.loss_reason = "on the links toward a disabled endpoint";
          end
        end
      end
    end
  endfunction

  // The restart renumbers the flows of the endpoint, as a reset does
  function automatic void forget(int ep);
    for (int peer = 0; peer < TB_NUM_EP; peer++) begin
      if (peer == ep) continue;
      tb_top.h.model.ctl_seq_valid[ep][peer] = 0;
      tb_top.h.model.ctl_log[ep][peer].delete();
      for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
        tb_top.h.model.forget_flow(rsf_flow(ep, peer, c));
        tb_top.h.model.forget_flow(rsf_flow(peer, ep, c));
      end
    end
  endfunction

  // One disable of ep for gap cycles, measured between the ends of the two register writes
  task automatic disable_for(int ep, int gap);
    int index = gap_ep.size();
    int flush_before;
    int flush_after;
    int in_before;
    longint rx_before;
    longint issue;
    longint clear_cycle;
    longint enable_cycle;
    longint quiet_end;
    longint moving;
    bit [31:0] status;

    tb_top.h.read_drop(ep, RSF_DROP_ING_FLUSH, flush_before);
    tb_top.h.wait_cycles($urandom_range(4 * RSF_SLOT_CYCLES));

    mark(ep, index);
    issue = tb_top.h.cycle;
    tb_top.h.write_reg_at(ep, RSF_REG_CTRL, CTRL_DISABLED, clear_cycle);
    mark(ep, index);
    forget(ep);

    // Both writes take the same number of cycles on the port, so the enable is issued that much
    // ahead of the cycle it must land in
    while (tb_top.h.cycle < clear_cycle + gap - (clear_cycle - issue)) tb_top.h.wait_cycles(1);
    mark(ep, index);
    tb_top.h.write_reg_at(ep, RSF_REG_CTRL, CTRL_ENABLED, enable_cycle);
    mark(ep, index);
    forget(ep);
    if (enable_cycle - clear_cycle != gap)
      tb_top.h.sb.error($sformatf("ep%0d: enable landed %0d cycles after the clear, %0d were asked",
                                  ep, enable_cycle - clear_cycle, gap));

    do begin
      tb_top.h.wait_cycles(32);
      tb_top.h.read_reg(ep, RSF_REG_STATUS, status);
    end while (status[RSF_STATUS_QUIET] && tb_top.h.cycle - enable_cycle < QUIET_LIMIT);
    if (status[RSF_STATUS_QUIET])
      tb_top.h.sb.error($sformatf("ep%0d: still quiet %0d cycles after the enable at cycle %0d",
                                  ep, QUIET_LIMIT, enable_cycle));
    quiet_end = tb_top.h.cycle;
    mark(ep, index);
    forget(ep);

    // Traffic must move both ways before the next disable
    rx_before = tb_top.h.rx_bytes[ep];
    in_before = tb_top.h.drv[ep].sent_packets;
    while ((tb_top.h.rx_bytes[ep] == rx_before || tb_top.h.drv[ep].sent_packets == in_before) &&
           tb_top.h.cycle - quiet_end < RECOVER_LIMIT)
      tb_top.h.wait_cycles(8);
    if (tb_top.h.rx_bytes[ep] == rx_before || tb_top.h.drv[ep].sent_packets == in_before)
      tb_top.h.sb.error($sformatf(
          "ep%0d: no traffic in the %0d cycles after the quiet period ended at cycle %0d (%0d bytes out, %0d packets in)",
          ep, RECOVER_LIMIT, quiet_end, tb_top.h.rx_bytes[ep] - rx_before,
          tb_top.h.drv[ep].sent_packets - in_before));
    moving = tb_top.h.cycle;
    tb_top.h.wait_cycles(SETTLE_CYCLES);
    tb_top.h.read_drop(ep, RSF_DROP_ING_FLUSH, flush_after);

    gap_ep.push_back(ep);
    gap_cycles.push_back(gap);
    flush_delta.push_back(flush_after - flush_before);
    clear_at.push_back(clear_cycle);
    $display("disable %0d: ep%0d cleared at cycle %0d for %0d cycles, quiet until %0d, moving at %0d, ING_FLUSH +%0d",
             index, ep, clear_cycle, enable_cycle - clear_cycle, quiet_end, moving,
             flush_after - flush_before);
  endtask

  // A dropped packet loses at least one cell and at most all of them, and a packet that was
  // marked and delivered lost none, so each disable's ING_FLUSH step lies between the number of
  // its dropped packets and their cells
  function automatic void check_flush();
    int total = 0;
    foreach (gap_ep[d]) begin
      int lost = 0;
      int cells = 0;
      foreach (marked[i])
      if (marked_by[i] == d && marked[i].deliver_time == 0) begin
        lost++;
        cells += marked[i].num_cells();
      end
      total += flush_delta[d];
      if (flush_delta[d] < lost || flush_delta[d] > cells)
        tb_top.h.sb.error($sformatf(
            "disable %0d: ep%0d ING_FLUSH grew by %0d, its %0d dropped packets hold %0d to %0d unsent cells",
            d, gap_ep[d], flush_delta[d], lost, lost, cells));
    end
    $display("%0d disables, %0d cells flushed", gap_ep.size(), total);
    if (total == 0) tb_top.h.sb.error("no disable caught a started packet");
  endfunction

  initial if (tb_top.h.selected("top_enable_gap")) begin
    int gaps[$];
    int second_at;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 800_000;
    tb_top.h.bring_up();

    // Every gap from 7 to 44 once, a few longer ones, and one of several hundred cycles
    for (int g = 7; g <= 44; g++) gaps.push_back(g);
    gaps.push_back(45);
    gaps.push_back($urandom_range(79, 46));
    gaps.push_back(80);
    gaps.push_back($urandom_range(600, 300));
    gaps.shuffle();
    second_at = $urandom_range(gaps.size() - 1);

    fork
      tb_top.h.keep_loaded(16'hF, PORT_DEPTH, 4'hF);
    join_none
    tb_top.h.wait_cycles(2_000);

    foreach (gaps[i]) begin
      if (i == second_at) disable_for(SECOND, SECOND_GAP);
      tb_top.h.wait_cycles($urandom_range(1_000, 200));
      disable_for(VICTIM, gaps[i]);
    end

    tb_top.h.load_on = 0;
    tb_top.h.wait_quiescent(200_000, 2 * tb_top.h.cfg.refresh + 512);
    check_flush();
    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_enable_gap");
  end
endmodule
