// Double-bit errors in RAM words under traffic: payload errors drop one packet, control-word errors raise fault and silence the endpoint

module tb_top_ram_fault;
  import rsf_tb_pkg::*;
  import rsf_ram_tap_pkg::*;

  localparam int SOURCE = 0;
  localparam int SINK = 1;
  localparam int CLASS = 1;
  localparam int LINK_EP = 2;
  localparam int REORDER_EP = 3;
  localparam int FAULT_LIMIT = 2;
  localparam int SILENT_CYCLES = 2_000;
  localparam int TAP_WAIT = 20_000;

  // Endpoints sit below g_ep[n] in the harness, so the taps know their endpoint from the path
  function automatic rsf_tap_req make_req(int ep, int depth, int width, bit two_port,
                                          rsf_tap_mode_e mode);
    rsf_tap_req req = new;
    string key = shape_key(ep, depth, width, two_port);
    req.ep = ep;
    req.depth = depth;
    req.width = width;
    req.two_port = two_port;
    req.mode = mode;
    // Two bits of the first 64-bit lane of a cell word lie in one codeword for either lane layout
    if (width >= 512) begin
      req.flip[5] = 1;
      req.flip[9] = 1;
    end else begin
      req.flip[0] = 1;
      req.flip[1] = 1;
    end
    if (!census.exists(key) || census[key] != 1)
      tb_top.h.sb.error($sformatf(
                        "ep%0d: %0d RAM models of %0dx%0d, cannot pick one",
                        ep,
                        census.exists(key) ? census[key] : 0,
                        depth,
                        width
                        ));
    return req;
  endfunction

  task automatic inject(rsf_tap_req req);
    longint start = tb_top.h.cycle;
    pending.push_back(req);
    while (!req.done && tb_top.h.cycle - start < TAP_WAIT) tb_top.h.wait_cycles(1);
    if (!req.done) tb_top.h.sb.error($sformatf("ep%0d: the %0dx%0d RAM was never accessed", req.ep,
                                               req.depth, req.width));
    else $display("flipped two bits of word %0d in %s at time %0t", req.addr, req.path, req.flip_time);
  endtask

  // The corrupted word leaves the macro at the first rising edge after the flip
  task automatic expect_fault(int ep, rsf_tap_req req, int unit);
    longint leave_edge = (req.flip_time + tb_top.h.HALF_PERIOD) / (2 * tb_top.h.HALF_PERIOD);
    longint fault_edge = -1;
    bit [31:0] status_lo;
    bit [31:0] status_hi;
    bit [63:0] status;
    while (fault_edge < 0 && $time / (2 * tb_top.h.HALF_PERIOD) < leave_edge + 64) begin
      @(posedge tb_top.h.clk);
      #1;
      if (tb_top.h.fault[ep] === 1'b1) fault_edge = $time / (2 * tb_top.h.HALF_PERIOD);
    end
    $display("ep%0d: word left the macro at edge %0d, fault at edge %0d", ep, leave_edge, fault_edge);
    if (fault_edge < 0 || fault_edge - leave_edge > FAULT_LIMIT)
      tb_top.h.sb.error($sformatf(
                        "ep%0d: fault %s after an uncorrectable control word (limit %0d cycles)",
                        ep,
                        fault_edge < 0 ? "never rose" : $sformatf("rose %0d cycles", fault_edge - leave_edge),
                        FAULT_LIMIT
                        ));
    tb_top.h.check_silent(ep, SILENT_CYCLES);
    tb_top.h.read_reg(ep, RSF_REG_FAULT_STATUS_LO, status_lo);
    tb_top.h.read_reg(ep, RSF_REG_FAULT_STATUS_HI, status_hi);
    status = {status_hi, status_lo};
    // The reorder table has parity and the link RAM SECDED, so either class names the error
    if (!status[RSF_CHK_W*unit+RSF_CHK_ECC2] && !status[RSF_CHK_W*unit+RSF_CHK_PARITY])
      tb_top.h.sb.error($sformatf(
                        "ep%0d: FAULT_STATUS %016x has neither the uncorrectable nor the parity bit of unit %0d",
                        ep,
                        status,
                        unit
                        ));
  endtask

  // A faulted endpoint is gone for the rest of the run
  function automatic void retire(int ep);
    tb_top.h.model.ep_dead[ep] = 1;
    // Its host gives up what was never accepted, which would hold off quiescence. A beat
    // already on s_axis keeps tvalid, because the handshake rules forbid taking it back and
    // the silent port never raises tready again.
    tb_top.h.drv[ep].queue.delete();
    if (tb_top.h.drv[ep].current != null) tb_top.h.model.aborted(tb_top.h.drv[ep].current);
    tb_top.h.drv[ep].current = null;
    foreach (tb_top.h.model.pending[f])
    foreach (tb_top.h.model.pending[f][i]) begin
      rsf_packet p = tb_top.h.model.pending[f][i];
      if (p.src == ep || p.dst == ep) begin
        p.may_lose = 1;
        p.loss_reason = "endpoint failed silent";
      end
    end
  endfunction

  initial if (tb_top.h.selected("top_ram_fault")) begin
    rsf_tap_req req;
    rsf_packet victim;
    int flow;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 600_000;
    tb_top.h.bring_up();

    // Control words first, on two endpoints that nobody else waits for afterwards
    tb_top.h.queue_random(LINK_EP, 400, RSF_MIN_PKT_BYTES, 1500, 16'h1 << REORDER_EP | 16'h1 << SOURCE, 4'hF);
    tb_top.h.wait_cycles(3_000);
    req = make_req(REORDER_EP, RSF_REORDER_ENTRIES, 16, 0, TAP_NEXT_READ);
    inject(req);
    if (req.done) expect_fault(REORDER_EP, req, RSF_UNIT_ROB);
    retire(REORDER_EP);

    req = make_req(LINK_EP, RSF_CBUF_CELLS, 32, 1, TAP_NEXT_READ);
    inject(req);
    if (req.done) expect_fault(LINK_EP, req, RSF_UNIT_ING);
    retire(LINK_EP);

    // The source also received from the failed endpoint, so its receive drops are not predicted
    for (int r = RSF_DROP_CTL_STALE; r < RSF_NUM_DROPS; r++) tb_top.h.model.free_mask[SOURCE][r] = 1;

    // Payload words on a flow of 32-cell packets between the two healthy endpoints
    flow = rsf_flow(SOURCE, SINK, CLASS);
    for (int n = 0; n < 30; n++) void'(tb_top.h.drv[SOURCE].send(SINK, CLASS, RSF_MAX_PKT_BYTES));
    tb_top.h.wait_cycles(1_000);

    // Cell buffer: the cell is never sent, its number is used, and the sink drops the packet
    req = make_req(SOURCE, RSF_CBUF_CELLS, RSF_CELL_ECC_BITS, 0, TAP_MIDDLE_CELL);
    inject(req);
    if (req.done) begin
      $display("cell buffer: cell %0d of %0d of packet %0d of flow %0d>%0d c%0d", req.cell_no,
               req.cells, req.pkt_no, req.src, req.dst, req.cls);
      do begin
        tb_top.h.wait_cycles(1);
        victim = tb_top.h.model.find_pending(req.src, req.dst, req.cls, req.pkt_no);
      end while (victim == null && !tb_top.h.drv[SOURCE].idle());
      if (victim == null) tb_top.h.sb.error("the packet with the corrupted cell never reached a VOQ");
      tb_top.h.model.cell_lost(req.src, req.dst, req.cls, req.pkt_no, "uncorrectable in the cell buffer");
      tb_top.h.model.exp_drop[SOURCE][RSF_DROP_ING_UNCORR]++;
      tb_top.h.sb.seq_skips[flow]++;
    end
    tb_top.h.wait_cycles(3_000);

    // Resequencing memory: the packet is dropped whole at reassembly
    req = make_req(SINK, RSF_ROB_CELLS, RSF_CELL_ECC_BITS, 0, TAP_MIDDLE_CELL);
    inject(req);
    if (req.done) begin
      $display("resequencing memory: cell %0d of %0d of packet %0d of flow %0d>%0d c%0d",
               req.cell_no, req.cells, req.pkt_no, req.src, req.dst, req.cls);
      victim = tb_top.h.model.find_pending(req.src, req.dst, req.cls, req.pkt_no);
      if (victim == null) tb_top.h.sb.error("the packet with the corrupted cell is not pending");
      else if (!victim.must_lose) begin
        victim.must_lose = 1;
        victim.loss_reason = "uncorrectable in the resequencing memory";
        tb_top.h.model.exp_drop[SINK][RSF_DROP_RSM_UNCORR]++;
      end
    end
    tb_top.h.wait_quiescent(300_000, 2 * tb_top.h.cfg.refresh + 512);

    // Credit packets leave reassembly whole or not at all, so the host must never see one cut short
    if (tb_top.h.sb.aborted_packets != 0)
      tb_top.h.sb.error($sformatf("%0d credit packets were partly delivered and then aborted",
                                  tb_top.h.sb.aborted_packets));
    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_ram_fault");
  end
endmodule
