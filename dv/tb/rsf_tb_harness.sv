// Four endpoints on a four-plane fabric model

module rsf_tb_harness;
  import rsf_tb_pkg::*;

  localparam int NUM_EP = TB_NUM_EP;

  localparam int HALF_PERIOD = 8;

  bit clk;
  always #HALF_PERIOD clk = ~clk;

  // Edges seen so far. It is derived from the time because a random initial state would scramble a counter.
  longint cycle;

  // Strobes stay low until the models first drive them, whatever the random initial state
  logic pins_live;

  // Endpoint pins
  logic rst_n[NUM_EP];
  logic [RSF_AXIS_W-1:0] s_axis_tdata[NUM_EP];
  logic [RSF_AXIS_KEEP_W-1:0] s_axis_tkeep[NUM_EP];
  logic s_axis_tlast[NUM_EP];
  logic [RSF_EP_W-1:0] s_axis_tdest[NUM_EP];
  logic [RSF_CLASS_W-1:0] s_axis_tuser[NUM_EP];
  logic s_axis_tvalid[NUM_EP];
  wire s_axis_tready[NUM_EP];
  wire [RSF_AXIS_W-1:0] m_axis_tdata[NUM_EP];
  wire [RSF_AXIS_KEEP_W-1:0] m_axis_tkeep[NUM_EP];
  wire m_axis_tlast[NUM_EP];
  wire [RSF_EP_W-1:0] m_axis_tid[NUM_EP];
  wire [RSF_CLASS_W-1:0] m_axis_tdest[NUM_EP];
  wire [2:0] m_axis_tuser[NUM_EP];
  wire m_axis_tvalid[NUM_EP];
  logic m_axis_tready[NUM_EP];
  wire [4*RSF_LINK_W-1:0] pl_tx_data[NUM_EP];
  wire [RSF_NUM_PLANES-1:0] pl_tx_valid[NUM_EP];
  logic [RSF_NUM_PLANES-1:0] pl_tx_credit[NUM_EP];
  logic [4*RSF_LINK_W-1:0] pl_rx_data[NUM_EP];
  logic [RSF_NUM_PLANES-1:0] pl_rx_valid[NUM_EP];
  wire [RSF_NUM_PLANES-1:0] pl_rx_credit[NUM_EP];
  logic sf_pulse;
  logic [RSF_APB_AW-1:0] paddr[NUM_EP];
  logic psel[NUM_EP];
  logic penable[NUM_EP];
  logic pwrite[NUM_EP];
  logic [31:0] pwdata[NUM_EP];
  wire [31:0] prdata[NUM_EP];
  wire pready[NUM_EP];
  wire pslverr[NUM_EP];
  logic latent_fault[NUM_EP];
  wire fault[NUM_EP];
  wire irq[NUM_EP];

  for (genvar e = 0; e < NUM_EP; e++) begin : g_ep
    rsf_top u_dut (
        .clk(clk),
        .rst_n(rst_n[e]),
        .s_axis_tdata(s_axis_tdata[e]),
        .s_axis_tkeep(s_axis_tkeep[e]),
        .s_axis_tlast(s_axis_tlast[e]),
        .s_axis_tdest(s_axis_tdest[e]),
        .s_axis_tuser(s_axis_tuser[e]),
        .s_axis_tvalid(s_axis_tvalid[e] & pins_live),
        .s_axis_tready(s_axis_tready[e]),
        .m_axis_tdata(m_axis_tdata[e]),
        .m_axis_tkeep(m_axis_tkeep[e]),
        .m_axis_tlast(m_axis_tlast[e]),
        .m_axis_tid(m_axis_tid[e]),
        .m_axis_tdest(m_axis_tdest[e]),
        .m_axis_tuser(m_axis_tuser[e]),
        .m_axis_tvalid(m_axis_tvalid[e]),
        .m_axis_tready(m_axis_tready[e] & pins_live),
        .pl_tx_data(pl_tx_data[e]),
        .pl_tx_valid(pl_tx_valid[e]),
        .pl_tx_credit(pl_tx_credit[e] & {RSF_NUM_PLANES{pins_live}}),
        .pl_rx_data(pl_rx_data[e]),
        .pl_rx_valid(pl_rx_valid[e] & {RSF_NUM_PLANES{pins_live}}),
        .pl_rx_credit(pl_rx_credit[e]),
        .sf_pulse(sf_pulse & pins_live),
        .paddr(paddr[e]),
        .psel(psel[e] & pins_live),
        .penable(penable[e] & pins_live),
        .pwrite(pwrite[e]),
        .pwdata(pwdata[e]),
        .pstrb(4'hF),
        .pprot(3'b000),
        .prdata(prdata[e]),
        .pready(pready[e]),
        .pslverr(pslverr[e]),
        .latent_fault(latent_fault[e] & pins_live),
        .fault(fault[e]),
        .irq(irq[e])
    );
  end

  // Testbench objects
  rsf_tb_config cfg;
  rsf_ref_model model;
  rsf_scoreboard sb;
  rsf_plane_model plane[TB_NUM_PLANES];
  rsf_host_driver drv[NUM_EP];
  rsf_host_monitor mon[NUM_EP];
  rsf_apb_master apb[NUM_EP];
  rsf_pulse_gen pulse;
  rsf_reset_ctrl resets;
  bit [31:0] resync_base[NUM_EP];
  int resync_grant_base;

  // Bytes delivered on m_axis per endpoint, counted per beat for the rate windows
  longint rx_bytes[NUM_EP];

  // Pin level of sf_pulse in the cycle before
  bit pulse_before;

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    cfg = new;
    model = new(cfg);
    sb = new(model, cfg);
    pulse = new;
    resets = new;
    for (int p = 0; p < TB_NUM_PLANES; p++) plane[p] = new(p, sb);
    for (int e = 0; e < NUM_EP; e++) begin
      drv[e] = new(e, model);
      mon[e] = new(e, sb);
      apb[e] = new;
    end
  end

  // Resets have their own process; the falling edge just after time zero resets the flops asynchronously
  initial begin
    for (int e = 0; e < NUM_EP; e++) rst_n[e] = 1'b1;
    pins_live = 1'b0;
    #1;
    for (int e = 0; e < NUM_EP; e++) rst_n[e] = 1'b0;
    @(posedge clk);
    pins_live <= 1'b1;
    forever begin
      @(posedge clk);
      for (int e = 0; e < NUM_EP; e++)
      rst_n[e] <= $time / (2 * HALF_PERIOD) >= resets.release_at[e];
    end
  end

  // Cycle-based models; every pin toward the endpoints changes right after the clock edge
  always @(posedge clk) begin
    bit next_reset[NUM_EP];
    longint edge_count;
    edge_count = $time / (2 * HALF_PERIOD);
    cycle <= edge_count + 1;

    for (int e = 0; e < NUM_EP; e++) begin
      next_reset[e] = edge_count < resets.release_at[e];
      if (next_reset[e] && !resets.level[e] && resets.ran[e]) begin
        model.endpoint_reset(e);
        for (int peer = 0; peer < NUM_EP; peer++)
        for (int c = 0; c < RSF_NUM_CLASSES; c++) sb.shown_seq_valid[rsf_flow(e, peer, c)] = 0;
        drv[e].endpoint_reset();
        mon[e].endpoint_reset();
      end
      resets.level[e] = next_reset[e];
      if (!next_reset[e]) resets.ran[e] = 1;
      sb.endpoint_in_reset[e] = next_reset[e];

      if (!next_reset[e] && m_axis_tvalid[e] && m_axis_tready[e] && pins_live)
        rx_bytes[e] += $countones(m_axis_tkeep[e]);

      if (!next_reset[e]) begin
        drv[e].tick(s_axis_tvalid[e] && s_axis_tready[e], edge_count);
        mon[e].tick(m_axis_tvalid[e], m_axis_tdata[e], m_axis_tkeep[e], m_axis_tlast[e],
                    m_axis_tid[e], m_axis_tdest[e], m_axis_tuser[e], edge_count);
      end
      s_axis_tvalid[e] <= drv[e].tvalid;
      s_axis_tdata[e]  <= drv[e].tdata;
      s_axis_tkeep[e]  <= drv[e].tkeep;
      s_axis_tlast[e]  <= drv[e].tlast;
      s_axis_tdest[e]  <= drv[e].tdest;
      s_axis_tuser[e]  <= drv[e].tuser;
      m_axis_tready[e] <= mon[e].tready;

      apb[e].tick(next_reset[e], pready[e], prdata[e], pslverr[e], edge_count);
      psel[e] <= apb[e].psel;
      penable[e] <= apb[e].penable;
      pwrite[e] <= apb[e].pwrite;
      paddr[e] <= apb[e].paddr;
      pwdata[e] <= apb[e].pwdata;
      latent_fault[e] <= cfg.latent_fault[e];
    end

    for (int p = 0; p < TB_NUM_PLANES; p++) begin
      for (int e = 0; e < NUM_EP; e++) begin
        plane[p].set_endpoint_reset(e, next_reset[e]);
        plane[p].ep_silenced[e] = fault[e] === 1'b1;
        plane[p].pin_tx_data[e]   = pl_tx_data[e][RSF_LINK_W*p+:RSF_LINK_W];
        plane[p].pin_tx_valid[e]  = pl_tx_valid[e][p];
        plane[p].pin_rx_credit[e] = pl_rx_credit[e][p];
      end
      plane[p].step(edge_count);
    end
    for (int e = 0; e < NUM_EP; e++) begin
      logic [  4*RSF_LINK_W-1:0] data;
      logic [RSF_NUM_PLANES-1:0] valid;
      logic [RSF_NUM_PLANES-1:0] credit;
      for (int p = 0; p < TB_NUM_PLANES; p++) begin
        data[RSF_LINK_W*p+:RSF_LINK_W] = plane[p].pin_rx_data[e];
        valid[p] = plane[p].pin_rx_valid[e];
        credit[p] = plane[p].pin_tx_credit[e];
      end
      pl_rx_data[e]   <= data;
      pl_rx_valid[e]  <= valid;
      pl_tx_credit[e] <= credit;
    end

    // Scheduled class, once a test has turned the model on
    if (model.sched_on) begin
      for (int e = 0; e < NUM_EP; e++)
      if (rst_n[e] === 1'b1)
        sb.sched_egress(e, edge_count, m_axis_tvalid[e], m_axis_tready[e], m_axis_tdata[e],
                        m_axis_tkeep[e], m_axis_tlast[e], m_axis_tid[e], m_axis_tdest[e],
                        m_axis_tuser[e]);
      if (sf_pulse && !pulse_before) model.sched_pulse(edge_count);
    end
    pulse_before = sf_pulse;
    sf_pulse <= pulse.tick(edge_count);

    if (edge_count >= cfg.watchdog_cycles) begin
      $display("TEST FAILED: watchdog expired at cycle %0d (%0d packets outstanding)", edge_count,
               model.outstanding());
      $fatal(1, "watchdog");
    end
  end

  // Register access
  task automatic apb_access(int ep, bit write, bit [15:0] addr, bit [31:0] wdata,
                            output bit [31:0] rdata, output bit slverr);
    rsf_apb_req req = new;
    req.write = write;
    req.addr  = addr;
    req.wdata = wdata;
    apb[ep].queue.push_back(req);
    while (!req.done) @(posedge clk);
    rdata  = req.rdata;
    slverr = req.slverr;
  endtask

  task automatic write_reg(int ep, bit [15:0] addr, bit [31:0] data);
    bit [31:0] unused;
    bit slverr;
    apb_access(ep, 1, addr, data, unused, slverr);
    if (slverr) sb.error($sformatf("ep%0d: write of %08x to %04x got pslverr", ep, data, addr));
  endtask

  task automatic read_reg(int ep, bit [15:0] addr, output bit [31:0] data);
    bit slverr;
    apb_access(ep, 0, addr, 0, data, slverr);
    if (slverr) sb.error($sformatf("ep%0d: read of %04x got pslverr", ep, addr));
  endtask

  // A write through the port's request queue, returning the cycle its access ended
  task automatic write_reg_at(int ep, bit [15:0] addr, bit [31:0] data, output longint at);
    rsf_apb_req req = new;
    req.write = 1;
    req.addr  = addr;
    req.wdata = data;
    apb[ep].queue.push_back(req);
    while (!req.done) wait_cycles(1);
    if (req.slverr) sb.error($sformatf("ep%0d: write of %08x to %04x got pslverr", ep, data, addr));
    at = req.end_time;
  endtask

  task automatic read_drop(int ep, int reason, output int value);
    bit [31:0] word;
    read_reg(ep, RSF_REG_DROP_BASE + 16'(4 * reason), word);
    value = word;
  endtask

  task automatic read_fault_status(int ep, output bit [63:0] status);
    bit [31:0] low;
    bit [31:0] high;
    read_reg(ep, RSF_REG_FAULT_STATUS_LO, low);
    read_reg(ep, RSF_REG_FAULT_STATUS_HI, high);
    status = {high, low};
  endtask

  // Random packets from one source to the endpoints in dst_mask
  function automatic void queue_random(int src, int count, int min_len, int max_len,
                                       bit [15:0] dst_mask, bit [3:0] class_mask);
    for (int n = 0; n < count; n++) begin
      int dst;
      int cls;
      do dst = $urandom_range(cfg.num_ep - 1); while (!dst_mask[dst] || dst == src);
      do cls = $urandom_range(RSF_NUM_CLASSES - 1); while (!class_mask[cls]);
      void'(drv[src].send(dst, cls, $urandom_range(max_len, min_len)));
    end
  endfunction

  task automatic wait_cycles(longint count);
    repeat (count) @(posedge clk);
  endtask

  // Endpoint bring-up from the register map
  task automatic configure(int ep, bit [3:0] plane_mask);
    write_reg(ep, RSF_REG_EP_ID, ep);
    write_reg(ep, RSF_REG_PEER_EN, (1 << cfg.num_ep) - 1);
    write_reg(ep, RSF_REG_EP_COUNT, cfg.num_ep);
    write_reg(ep, RSF_REG_PLANE_MASK, plane_mask);
    write_reg(ep, RSF_REG_COMMIT, 1);
  endtask

  task automatic enable(int ep);
    write_reg(ep, RSF_REG_CTRL, (1 << RSF_CTRL_ENABLE) | (1 << RSF_CTRL_FAIL_SILENT));
  endtask

  task automatic wait_planes(int ep, bit [3:0] plane_mask, longint limit);
    bit [31:0] status;
    longint start = cycle;
    do begin
      wait_cycles(64);
      read_reg(ep, RSF_REG_STATUS, status);
    end while ((status[RSF_STATUS_PLANE_ACT_HI:RSF_STATUS_PLANE_ACT_LO] != plane_mask ||
                status[RSF_STATUS_QUIET]) && cycle - start < limit);
    if (status[RSF_STATUS_PLANE_ACT_HI:RSF_STATUS_PLANE_ACT_LO] != plane_mask || status[RSF_STATUS_QUIET])
      sb.error($sformatf(
               "ep%0d: STATUS %08x after %0d cycles, active planes never reached %x",
               ep,
               status,
               cycle - start,
               plane_mask
               ));
    else $display("ep%0d: up at cycle %0d, STATUS %08x", ep, cycle, status);
  endtask

  // Commit applies at the first boundary, which the first pulse after enable makes
  task automatic bring_up();
    bit [31:0] value;
    bit [31:0] count;
    longint start;
    while (cycle < 16) @(posedge clk);
    for (int p = 0; p < TB_NUM_PLANES; p++) plane[p].ka_timeout = cfg.ka_timeout;
    for (int e = 0; e < cfg.num_ep; e++) configure(e, cfg.plane_mask);
    for (int e = 0; e < cfg.num_ep; e++) begin
      automatic int ep = e;
      fork
        enable(ep);
      join_none
    end
    wait fork;
    if (pulse.next_pulse < 0) pulse.start(cycle + 20);

    start = cycle;
    for (int e = 0; e < cfg.num_ep; e++) begin
      do begin
        wait_cycles(32);
        read_reg(e, RSF_REG_ACT_EP_COUNT, count);
        read_reg(e, RSF_REG_ACT_PLANE_MASK, value);
      end while ((count != cfg.num_ep || value != cfg.plane_mask) &&
                 cycle - start < pulse.period + 512);
      if (count != cfg.num_ep || value != cfg.plane_mask)
        sb.error(
            $sformatf(
            "ep%0d: ACT_EP_COUNT %0d and ACT_PLANE_MASK %x never took the commit", e, count, value
            ));
    end
    for (int e = 0; e < cfg.num_ep; e++) wait_planes(e, cfg.plane_mask, 20_000);

    // Start-up syncs are over by now, so later ones count against the test
    wait_cycles(RSF_DEF_QUIET);
    for (int e = 0; e < cfg.num_ep; e++) read_reg(e, RSF_REG_RESYNC_CNT, resync_base[e]);
    resync_grant_base = model.resync_grants;
  endtask

  // Waits until every required packet is out, then lets the refresh settle the control state
  task automatic wait_quiescent(longint limit, longint settle);
    longint start = cycle;
    bit busy;
    do begin
      wait_cycles(32);
      busy = model.outstanding_required(cycle) != 0;
      for (int e = 0; e < NUM_EP; e++) if (!drv[e].idle()) busy = 1;
    end while (busy && cycle - start < limit);
    if (busy)
      sb.error($sformatf(
               "traffic did not drain in %0d cycles, %0d packets outstanding",
               limit,
               model.outstanding_required(cycle)
               ));
    else $display("traffic drained at cycle %0d", cycle);
    wait_cycles(settle);
  endtask

  task automatic read_drops(int ep, output int counts[RSF_NUM_DROPS]);
    for (int r = 0; r < RSF_NUM_DROPS; r++) begin
      bit [31:0] value;
      read_reg(ep, RSF_REG_DROP_BASE + 16'(4 * r), value);
      counts[r] = value;
    end
  endtask

  task automatic print_link_stats();
    for (int p = 0; p < TB_NUM_PLANES; p++)
      $display(
          "plane %0d: %0d data, %0d control and %0d keepalive cells",
          p,
          model.data_cells[p],
          model.ctrl_cells[p],
          model.keepalive_cells[p]
      );
  endtask

  // End-of-test checks shared by the traffic tests
  task automatic final_checks(bit conservation, bit no_resync);
    int counts[RSF_NUM_DROPS];
    bit [31:0] value;
    sb.check_end();
    if (conservation) sb.check_conservation(cfg.num_ep);
    for (int e = 0; e < cfg.num_ep; e++) begin
      if (model.ep_dead[e]) continue;
      read_drops(e, counts);
      sb.check_drops(e, counts);
      if (!model.was_reset[e] && !model.free_mask[e][RSF_DROP_ING_FLUSH]) begin
        read_reg(e, RSF_REG_PKTS_IN, value);
        if (value != model.packets_in[e])
          sb.error($sformatf("ep%0d: PKTS_IN %0d, host sent %0d", e, value, model.packets_in[e]));
        read_reg(e, RSF_REG_PKTS_OUT, value);
        if (value != sb.delivered_packets[e])
          sb.error($sformatf("ep%0d: PKTS_OUT %0d, host received %0d", e, value, sb.delivered_packets[e]));
      end
      read_reg(e, RSF_REG_RESYNC_CNT, value);
      $display("ep%0d: %0d syncs after start-up, delivered %0d packets, %0d bytes", e,
               value - resync_base[e], sb.delivered_packets[e], sb.delivered_bytes[e]);
      if (no_resync && value != resync_base[e])
        sb.error($sformatf(
                 "ep%0d: %0d syncs after start-up with no reset", e, value - resync_base[e]));
      if (fault[e]) sb.error($sformatf("ep%0d: fault output is high", e));
    end
    if (no_resync && model.resync_grants != resync_grant_base)
      sb.error($sformatf(
               "%0d grants with resync seen on the planes after start-up",
               model.resync_grants - resync_grant_base
               ));
    print_link_stats();
    for (int p = 0; p < TB_NUM_PLANES; p++)
      if (plane[p].misrouted != 0)
        $display("plane %0d: %0d cells for absent endpoints", p, plane[p].misrouted);
  endtask

  task automatic finish(string name);
    $display("%s: accepted %0d, delivered %0d, lost %0d, aborted on the host port %0d, cycles %0d",
             name, model.accepted_count, sb.delivered_count, sb.lost_count, model.aborted_count,
             cycle);
    if (sb.errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED: %0d errors", sb.errors);
      $fatal(1, "%s failed", name);
    end
    $finish;
  endtask
  // Delivered rate in Gb/s of bytes over cycles at 64 MHz
  function automatic real gbps(longint bytes, longint cycles);
    return cycles <= 0 ? 0.0 : real'(bytes) * 8.0 * 64.0e6 / real'(cycles) / 1.0e9;
  endfunction

  // Lowest rate of any endpoint in mask over consecutive windows of the given length
  task automatic worst_rate(bit [15:0] ep_mask, int window, int windows, output real worst);
    worst = 1.0e9;
    repeat (windows) begin
      longint start_bytes[NUM_EP];
      for (int e = 0; e < NUM_EP; e++) start_bytes[e] = rx_bytes[e];
      wait_cycles(window);
      for (int e = 0; e < NUM_EP; e++) begin
        real rate = gbps(rx_bytes[e] - start_bytes[e], window);
        if (ep_mask[e] && rate < worst) worst = rate;
      end
    end
  endtask

  // Samples the delivered bytes every step cycles from now on. Recovery is the end of the first
  // window of window cycles, starting at or after now, in which every endpoint in ep_mask
  // delivered at least gbps_target, provided every window ending in the next hold cycles does
  // too. A burst of held packets after a gap skip would otherwise pass for recovery. It is -1
  // when that has not happened after limit cycles.
  task automatic measure_recovery(bit [15:0] ep_mask, int window, int step, int hold,
                                  real gbps_target, longint limit, output longint recovered,
                                  output real last_worst);
    longint history[NUM_EP][$];
    longint start = cycle;
    longint candidate = -1;
    int lag = window / step;
    recovered  = -1;
    last_worst = 0.0;
    for (int e = 0; e < NUM_EP; e++) history[e].push_back(rx_bytes[e]);
    while (cycle - start < limit + hold) begin
      wait_cycles(step);
      for (int e = 0; e < NUM_EP; e++) history[e].push_back(rx_bytes[e]);
      if (history[0].size() > lag) begin
        real worst = 1.0e9;
        for (int e = 0; e < NUM_EP; e++) begin
          int last = history[e].size() - 1;
          real rate = gbps(history[e][last] - history[e][last-lag], window);
          if (ep_mask[e] && rate < worst) worst = rate;
        end
        last_worst = worst;
        if (worst < gbps_target) candidate = -1;
        else if (candidate < 0 && cycle - start <= limit) candidate = cycle;
        if (candidate >= 0 && cycle - candidate >= hold) begin
          recovered = candidate - start;
          return;
        end
      end
    end
  endtask

  // Keeps at least depth uniform packets queued at every source in ep_mask while load_on is set,
  // so that a rate window never measures an idle source
  bit load_on;

  task automatic keep_loaded(bit [15:0] ep_mask, int depth, bit [3:0] class_mask);
    load_on = 1;
    while (load_on) begin
      for (int e = 0; e < cfg.num_ep; e++)
      if (ep_mask[e] && drv[e].queue.size() < depth)
        queue_random(e, depth - drv[e].queue.size(), RSF_MIN_PKT_BYTES, 1500, ep_mask, class_mask);
      wait_cycles(64);
    end
  endtask

  // One line for the results table, and an error when the target is missed
  task automatic report_recovery(longint recovered, real last_worst, int window, longint target);
    bit starved = 0;
    for (int e = 0; e < cfg.num_ep; e++) if (drv[e].idle()) starved = 1;
    $display("RECOVERY cycles=%0d target=%0d window=%0d", recovered, target, window);
    if (recovered < 0)
      sb.error($sformatf(
               "rate never returned to 4 Gb/s, worst endpoint %0.2f Gb/s in the last window%s",
               last_worst,
               starved ? " (some source ran out of packets)" : ""
               ));
    else if (recovered > target)
      sb.error($sformatf("recovery took %0d cycles, target %0d", recovered, target));
  endtask

  // Timebase lock on every endpoint at the next pulse
  task automatic lock_all();
    bit [31:0] status;
    longint pulses;
    for (int e = 0; e < cfg.num_ep; e++) begin
      write_reg(e, RSF_REG_TB_LOAD_LO, 0);
      write_reg(e, RSF_REG_TB_LOAD_HI, 0);
      write_reg(e, RSF_REG_TB_CTRL, 1);
    end
    model.sched_armed = 1;
    pulses = pulse.count;
    while (pulse.count == pulses) wait_cycles(1);
    wait_cycles(16);
    for (int e = 0; e < cfg.num_ep; e++) begin
      read_reg(e, RSF_REG_STATUS, status);
      if (!status[RSF_STATUS_LOCKED]) sb.error($sformatf("ep%0d: not locked after an armed pulse", e));
    end
  endtask

  // A scheduled flow from src in one slot of every 8 on each plane of slot_planes, with its class
  // scheduled on every endpoint. The calendar swap and the mode change take the same boundary.
  task automatic setup_sched(int src, int dst, int cls, bit [3:0] slot_planes, int delay);
    bit [31:0] mode;
    longint boundary;
    rsf_sched_calendar calendar = new;

    // The model sees the lock, D and partition before any scheduled cell exists
    model.sched_on  = 1;
    model.tb_load   = 0;
    model.lock_mask = '0;
    for (int e = 0; e < cfg.num_ep; e++) begin
      model.lock_mask[e]  = 1'b1;
      model.sched_part[e] = cfg.sched_part;
    end
    model.set_delay(0, delay);
    lock_all();

    for (int e = 0; e < cfg.num_ep; e++) write_reg(e, RSF_REG_DELAY, delay);
    for (int p = 0; p < TB_NUM_PLANES; p++) begin
      if (!slot_planes[p]) continue;
      for (int slot = 1; slot < RSF_SLOTS; slot += 8) begin
        calendar.entry[p][slot] = 8'(dst | (cls << RSF_CAL_CLASS_LO) | (1 << RSF_CAL_VALID));
        write_reg(src, RSF_REG_CAL_BASE + 16'(4 * (RSF_SLOTS * p + slot)),
                  32'(calendar.entry[p][slot]));
      end
    end
    write_reg(src, RSF_REG_CAL_CTRL, 1 << RSF_CAL_CTRL_ARM);
    mode = RSF_DEF_CLASS_MODE;
    mode[2*cls+:2] = RSF_MODE_SCHED;
    sb.sched_allowed = 1;
    commit_all((1 << cfg.num_ep) - 1, RSF_REG_CLASS_MODE, mode, RSF_REG_ACT_CLASS_MODE, boundary);

    // The swap was armed before the commit, so the new bank is in force by the commit's boundary
    for (int e = 0; e < cfg.num_ep; e++) model.set_class_mode(e, 8'(mode), boundary);
    if (!model.timebase_known()) sb.error("no stamp from a locked endpoint before the mode commit");
    else model.set_calendar(src, model.superframe_of(model.time_at(boundary + 16)), calendar);
  endtask

  // True once any scheduled cell has entered a plane
  function automatic bit sched_seen();
    for (int p = 0; p < TB_NUM_PLANES; p++) if (sb.sched_cells[p] != 0) return 1;
    return 0;
  endfunction

  // Scheduled drops of one endpoint, from every counter that can hold one
  task automatic read_sched_drops(int ep, output int total);
    int counts[RSF_NUM_DROPS];
    read_drops(ep, counts);
    total = counts[RSF_DROP_ING_SCHED_CAP] + counts[RSF_DROP_ING_SCHED_UNLOCKED] +
        counts[RSF_DROP_TX_SCHED_MISS] + counts[RSF_DROP_RSM_SCHED_BP];
    for (int r = RSF_DROP_SCHED_LATE; r <= RSF_DROP_SCHED_MISMATCH; r++) total += counts[r];
  endtask

  // Kills a plane while some endpoint has a credit cell that is not an EOP half on its wire
  task automatic kill_mid_packet(int p, longint limit, output longint kill_time);
    longint start = cycle;
    bit found = 0;
    while (!found && cycle - start < limit) begin
      @(posedge clk);
      #1;
      for (int e = 0; e < cfg.num_ep; e++) if (plane[p].mid_packet_on_wire(e)) found = 1;
    end
    if (!found) sb.error($sformatf("plane %0d: no packet in flight to kill it under", p));
    plane[p].kill();
    kill_time = cycle;
    $display("plane %0d killed at cycle %0d", p, kill_time);
  endtask

  // Down for down_cycles, then up for up_cycles, count times
  task automatic flap(int p, int down_cycles, int up_cycles, int count);
    repeat (count) begin
      plane[p].kill();
      $display("plane %0d down at cycle %0d for %0d cycles", p, cycle, down_cycles);
      wait_cycles(down_cycles);
      plane[p].revive();
      wait_cycles(up_cycles);
    end
  endtask

  // Reset of one endpoint for the given cycles, starting now
  task automatic reset_endpoint(int ep, int cycles, output longint release_cycle);
    // Set away from the clock edge, so the reset pin and the models' reset
    // of their host ports both see it at the same edge.
    @(negedge clk);
    release_cycle = cycle + cycles;
    resets.release_at[ep] = release_cycle;
    wait_cycles(2);
    if (rst_n[ep] !== 1'b0) sb.error($sformatf("ep%0d did not enter reset", ep));
    $display("ep%0d held in reset until cycle %0d", ep, release_cycle);
  endtask

  // An APB read of ID and an AXI beat are both waiting when the reset ends. The read must start
  // in that first cycle and complete with the ID, and tready must stay low while disabled.
  task automatic first_cycle_access(int ep, longint release_cycle, bit [3:0] class_mask = 4'hF);
    rsf_apb_req req = new;
    bit tvalid_first;
    bit tready_first;
    drv[ep].gap_pct = 0;
    if (drv[ep].idle()) queue_random(ep, 2, RSF_MIN_PKT_BYTES, 1500, 16'hF, class_mask);
    req.addr = RSF_REG_ID;
    apb[ep].queue.push_back(req);
    fork
      begin
        while (!req.done) wait_cycles(1);
        if (req.start_time != release_cycle)
          sb.error($sformatf(
                   "ep%0d: APB access started at cycle %0d, reset ended at %0d",
                   ep,
                   req.start_time,
                   release_cycle
                   ));
        if (req.aborted || req.slverr || req.rdata != RSF_ID_VALUE)
          sb.error($sformatf(
                   "ep%0d: first APB read after reset returned %08x (pslverr %0d)",
                   ep,
                   req.rdata,
                   req.slverr
                   ));
        else
          $display(
              "ep%0d: APB read in the first cycle after reset took %0d cycles",
              ep,
              req.end_time - req.start_time
          );
      end
      begin
        while (cycle <= release_cycle) wait_cycles(1);
        @(negedge clk);
        tvalid_first = s_axis_tvalid[ep];
        tready_first = s_axis_tready[ep];
      end
    join
    if (!tvalid_first) sb.error($sformatf("ep%0d: no AXI beat offered in the first cycle after reset", ep));
    if (tready_first) sb.error($sformatf("ep%0d: s_axis_tready high while still disabled", ep));
  endtask

  // Configures and enables an endpoint again after its reset. The planes start at once on the
  // free-running grid, and the commit is taken at the next boundary.
  task automatic rejoin(int ep);
    configure(ep, cfg.plane_mask);
    enable(ep);
    wait_planes(ep, cfg.plane_mask, 20_000);
  endtask

  // While ep restarts, a peer may lose what it sends toward ep until ep's restart announcement has
  // reached it, plus margin cycles for the peer to act on it. Packets the peer had not started by
  // then must still be delivered, including those queued before the reset.
  task automatic track_restart(int ep, longint reset_cycle, longint margin, longint limit);
    longint learned[NUM_EP];
    bit done[NUM_EP];
    bit busy;
    longint start = cycle;
    for (int peer = 0; peer < NUM_EP; peer++) begin
      learned[peer] = -1;
      done[peer] = peer == ep || peer >= cfg.num_ep || model.ep_dead[peer];
    end
    do begin
      @(posedge clk);
      #1;
      busy = 0;
      for (int peer = 0; peer < cfg.num_ep; peer++) begin
        if (done[peer]) continue;
        busy = 1;
        for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
          int flow = rsf_flow(peer, ep, c);
          foreach (model.pending[flow][i]) begin
            rsf_packet p = model.pending[flow][i];
            if (p.pkt_no <= model.last_pkt[flow] && !p.must_lose) begin
              p.may_lose = 1;
              p.loss_reason = "sent toward a restarting endpoint";
            end
          end
        end
        if (learned[peer] < 0) begin
          for (int p = 0; p < TB_NUM_PLANES; p++)
          if (plane[p].last_restart_out[peer][ep] > reset_cycle) learned[peer] = cycle;
          if (learned[peer] >= 0) $display("ep%0d: restart of ep%0d reached it at cycle %0d", peer, ep, learned[peer]);
        end else if (cycle >= learned[peer] + margin) begin
          int kept = 0;
          for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
            int flow = rsf_flow(peer, ep, c);
            foreach (model.pending[flow][i]) begin
              rsf_packet p = model.pending[flow][i];
              if (p.pkt_no > model.last_pkt[flow] && !p.must_lose) begin
                p.may_lose = 0;
                kept++;
              end
            end
          end
          $display("ep%0d: %0d packets still queued for ep%0d must be delivered", peer, kept, ep);
          done[peer] = 1;
        end
      end
    end while (busy && cycle - start < limit);
    for (int peer = 0; peer < cfg.num_ep; peer++) begin
      if (done[peer]) continue;
      sb.error($sformatf("ep%0d never received a restart announcement from ep%0d", peer, ep));
      for (int p = 0; p < TB_NUM_PLANES; p++)
      $display("plane %0d: %0d control cells from ep%0d to ep%0d, last announcement at cycle %0d",
               p, plane[p].ctrl_out[peer][ep], ep, peer, plane[p].last_restart_out[peer][ep]);
    end
  endtask

  // Per-cycle check of fail-silent on one endpoint for the given cycles
  task automatic check_silent(int ep, longint cycles);
    longint start = cycle;
    int bad = 0;
    while (cycle - start < cycles) begin
      @(posedge clk);
      #1;
      if (s_axis_tready[ep] !== 1'b0 || m_axis_tvalid[ep] !== 1'b0 || pl_tx_valid[ep] !== '0) begin
        if (bad < 5)
          sb.error($sformatf(
                   "ep%0d: fail-silent broken at cycle %0d (s_axis_tready %b, m_axis_tvalid %b, pl_tx_valid %b)",
                   ep,
                   cycle,
                   s_axis_tready[ep],
                   m_axis_tvalid[ep],
                   pl_tx_valid[ep]
                   ));
        bad++;
      end
    end
  endtask

  // Commit of new shadow values at every endpoint in ep_mask, all taken at one boundary
  task automatic commit_all(bit [15:0] ep_mask, bit [15:0] addr, bit [31:0] value,
                            bit [15:0] active_addr, output longint boundary);
    bit [31:0] readback;
    longint pulses;
    // Stay clear of a boundary so that every endpoint commits for the same one
    while (pulse.next_pulse - cycle < 600) wait_cycles(16);
    pulses = pulse.count;
    for (int e = 0; e < cfg.num_ep; e++) begin
      automatic int ep = e;
      if (ep_mask[e])
        fork
          begin
            write_reg(ep, addr, value);
            write_reg(ep, RSF_REG_COMMIT, 1);
          end
        join_none
    end
    wait fork;
    if (pulse.count != pulses) sb.error("a boundary passed while the commits were written");
    while (pulse.count == pulses) wait_cycles(1);
    boundary = cycle;
    wait_cycles(16);
    for (int e = 0; e < cfg.num_ep; e++) begin
      if (!ep_mask[e]) continue;
      read_reg(e, active_addr, readback);
      if (readback != value)
        sb.error($sformatf(
                 "ep%0d: active copy of %04x reads %0x after the boundary, %0x committed",
                 e,
                 addr,
                 readback,
                 value
                 ));
    end
    $display("committed %0x to %04x at the boundary near cycle %0d", value, addr, boundary);
  endtask

  // Control cells from src to dst dropped on every plane until release_ctrl
  function automatic void hold_ctrl(int src, int dst);
    for (int p = 0; p < TB_NUM_PLANES; p++) plane[p].ctrl_hold[src][dst] = 1;
  endfunction

  // Ends the hold. Only the newest held cell of all planes goes on, so the silence ends within
  // one plane transit of now.
  function automatic void release_ctrl(int src, int dst);
    int newest = -1;
    for (int p = 0; p < TB_NUM_PLANES; p++)
    if (plane[p].ctrl_held_last[src][dst] != null &&
        (newest < 0 || plane[p].ctrl_held_start[src][dst] > plane[newest].ctrl_held_start[src][dst]))
      newest = p;
    for (int p = 0; p < TB_NUM_PLANES; p++) plane[p].resume_ctrl(src, dst, p == newest, cycle);
  endfunction

  // Cells ep has sent on any plane since the last call, oldest first by the cycle of beat 0
  function automatic void take_sent(int ep, ref rsf_cell cells[$], ref longint starts[$]);
    cells.delete();
    starts.delete();
    forever begin
      int first = -1;
      for (int p = 0; p < TB_NUM_PLANES; p++)
      if (plane[p].in_log[ep].size() != 0 &&
          (first < 0 || plane[p].in_log_start[ep][0] < plane[first].in_log_start[ep][0]))
        first = p;
      if (first < 0) return;
      cells.push_back(plane[first].in_log[ep].pop_front());
      starts.push_back(plane[first].in_log_start[ep].pop_front());
    end
  endfunction

  function automatic void top_up(int src, int depth, int min_len, int max_len, bit [15:0] dst_mask,
                                 bit [3:0] class_mask);
    while (drv[src].queue.size() < depth) queue_random(src, 1, min_len, max_len, dst_mask, class_mask);
  endfunction

  // Slow plane returns at one endpoint
  task automatic wait_plane_up(int ep, int p, bit up, longint limit, int poll, output longint seen);
    bit [31:0] status;
    longint start = cycle;
    seen = -1;
    do begin
      wait_cycles(poll);
      read_reg(ep, RSF_REG_STATUS, status);
    end while (status[RSF_STATUS_PLANE_UP_LO+p] != up && cycle - start < limit);
    if (status[RSF_STATUS_PLANE_UP_LO+p] == up) seen = cycle;
  endtask

  task automatic cut_plane_link(int ep, int p, int round, int poll, output longint kill_time,
                                output longint down_time);
    kill_time = cycle;
    plane[p].kill_link(ep, 1);
    wait_plane_up(ep, p, 0, 4 * cfg.ka_timeout, poll, down_time);
    if (down_time < 0) begin
      sb.error($sformatf("return %0d: plane %0d still up at ep%0d %0d cycles after its link died",
                         round, p, ep, cycle - kill_time));
      down_time = cycle;
    end
  endtask

  task automatic restore_plane_link(int ep, int p, int round, int poll, output longint revive_time,
                                    output longint up_time);
    revive_time = cycle;
    plane[p].revive_link(ep);
    wait_plane_up(ep, p, 1, 8 * cfg.ka_timeout, poll, up_time);
    if (up_time < 0) begin
      sb.error($sformatf("return %0d: plane %0d never came back at ep%0d", round, p, ep));
      up_time = cycle;
    end
  endtask

  function automatic void check_down_plane_idle(int ep, int p, int round, longint data_at_down);
    if (plane[p].data_in_cells != data_at_down)
      sb.error($sformatf("return %0d: %0d credit cells entered plane %0d while it was down at ep%0d",
                         round, plane[p].data_in_cells - data_at_down, p, ep));
  endfunction

  function automatic void set_plane_latency(int slow, int slow_min, int slow_max, int fast_min,
                                            int fast_max);
    for (int p = 0; p < TB_NUM_PLANES; p++) begin
      plane[p].lat_min = p == slow ? slow_min : fast_min;
      plane[p].lat_max = p == slow ? slow_max : fast_max;
    end
  endfunction

  // Control cells from src to dst that name joined in tx_mask are dropped on the planes in carriers
  function automatic void drop_tx_mask(int src, int dst, int joined, bit [3:0] carriers, bit on);
    for (int p = 0; p < TB_NUM_PLANES; p++)
    if (carriers[p]) plane[p].tx_mask_drop[src][dst] = on ? 4'h1 << joined : 4'h0;
  endfunction

  task automatic read_losses(int ep, output int window, output int group);
    int counts[RSF_NUM_DROPS];
    read_drops(ep, counts);
    window = counts[RSF_DROP_ROB_WINDOW];
    group = counts[RSF_DROP_RSM_GAP] + counts[RSF_DROP_RSM_NO_SOP] + counts[RSF_DROP_RSM_LENGTH];
  endtask

  // Every packet from src reaches dst, for a case in which no link or plane dies holding one
  task automatic check_no_loss(int src, int dst);
    int window;
    int group;
    int undelivered = 0;
    read_losses(dst, window, group);
    $display("ep%0d: ROB_WINDOW %0d, RSM_GAP/NO_SOP/LENGTH %0d (model %0d and %0d), %0d of %0d packets from ep%0d delivered",
             dst, window, group, model.exp_drop[dst][RSF_DROP_ROB_WINDOW], model.gap_group(dst),
             sb.delivered_packets[dst], model.packets_in[src], src);
    if (model.exp_drop[dst][RSF_DROP_ROB_WINDOW] != 0 || model.gap_group(dst) != 0)
      sb.error("the model saw a cell lost in a plane, which this case never loses");
    if (window != 0)
      sb.error($sformatf("ep%0d: %0d cells of ep%0d dropped as ROB_WINDOW", dst, window, src));
    if (group != 0)
      sb.error($sformatf("ep%0d: %0d packets of ep%0d dropped by reassembly", dst, group, src));
    for (int c = 0; c < RSF_NUM_CLASSES; c++) undelivered += model.pending[rsf_flow(src, dst, c)].size();
    if (undelivered != 0 || sb.delivered_packets[dst] != model.packets_in[src])
      sb.error($sformatf("ep%0d delivered %0d of the %0d packets ep%0d sent, %0d still pending",
                         dst, sb.delivered_packets[dst], model.packets_in[src], src, undelivered));
  endtask

  // Test selection for the shared top-level build
  function automatic bit selected(string name);
    string chosen;
    if (!$value$plusargs("test=%s", chosen)) return 0;
    return chosen == name;
  endfunction

endmodule
