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
        drv[e].endpoint_reset();
        mon[e].endpoint_reset();
      end
      resets.level[e] = next_reset[e];
      if (!next_reset[e]) resets.ran[e] = 1;
      sb.endpoint_in_reset[e] = next_reset[e];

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
      busy = model.outstanding_required() != 0;
      for (int e = 0; e < NUM_EP; e++) if (!drv[e].idle()) busy = 1;
    end while (busy && cycle - start < limit);
    if (busy)
      sb.error($sformatf(
               "traffic did not drain in %0d cycles, %0d packets outstanding",
               limit,
               model.outstanding_required()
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
  // Test selection for the shared top-level build
  function automatic bit selected(string name);
    string chosen;
    if (!$value$plusargs("test=%s", chosen)) return 0;
    return chosen == name;
  endfunction

endmodule
