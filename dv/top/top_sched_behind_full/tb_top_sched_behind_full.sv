// Scheduled packets offered while the cell buffer has no room for a credit cell

module tb_top_sched_behind_full;
  import rsf_tb_pkg::*;

  localparam int VICTIM = 0;
  localparam int VOQ_CAP = 4_095;
  localparam int TARGET_CELLS = 2_046;
  localparam int BIG_CELLS = 23;
  localparam int BIG_BYTES = BIG_CELLS * RSF_CELL_BYTES;
  localparam int RUNT_BYTES = 2 * RSF_AXIS_KEEP_W;
  localparam int CREDIT_CLASS = 0;
  localparam int SETTLE_CYCLES = 3_000;
  localparam int WATCH_CYCLES = 5_000;
  localparam int MAX_ROUNDS = 20;

  longint accepted_cells;

  function automatic int cells_of(int bytes);
    return (bytes + RSF_CELL_BYTES - 1) / RSF_CELL_BYTES;
  endfunction

  function automatic longint credit_cells_sent();
    longint count = 0;
    for (int p = 0; p < TB_NUM_PLANES; p++)
    foreach (tb_top.h.plane[p].in_hdrs[VICTIM][i])
    if (rsf_decode_hdr(tb_top.h.plane[p].in_hdrs[VICTIM][i]).kind == RSF_KIND_CREDIT) count++;
    return count;
  endfunction

  // Sends one credit packet and waits until the port has taken it
  task automatic send_credit(int bytes, int dst);
    longint start = tb_top.h.cycle;
    void'(tb_top.h.drv[VICTIM].send(dst, CREDIT_CLASS, bytes));
    while (!tb_top.h.drv[VICTIM].idle() && tb_top.h.cycle - start < SETTLE_CYCLES)
      tb_top.h.wait_cycles(1);
    if (!tb_top.h.drv[VICTIM].idle())
      tb_top.h.sb.error($sformatf("ep%0d: a %0d-byte credit packet was not taken in %0d cycles with %0d cells stored",
                                  VICTIM, bytes, SETTLE_CYCLES, accepted_cells - credit_cells_sent()));
    accepted_cells += cells_of(bytes);
  endtask

  // Waits until the destinations have stopped granting
  task automatic wait_no_grants();
    longint sent_before;
    int rounds = 0;
    do begin
      sent_before = credit_cells_sent();
      tb_top.h.wait_cycles(SETTLE_CYCLES);
      rounds++;
    end while (credit_cells_sent() != sent_before && rounds < MAX_ROUNDS);
    if (credit_cells_sent() != sent_before)
      tb_top.h.sb.error($sformatf("ep%0d still sends credit cells after %0d cycles with every peer holding m_axis",
                                  VICTIM, rounds * SETTLE_CYCLES));
  endtask

  // Offers one packet and fails on every cycle one of its beats waits for tready
  task automatic watch(rsf_packet p, string what);
    longint offered = -1;
    int held = 0;
    int waited = 0;
    string waits = "";
    // Sample before the first wait, because a packet queued behind another is offered in the
    // cycle its predecessor is taken
    while (p.accept_time == 0 && waited < WATCH_CYCLES) begin
      if (tb_top.h.drv[VICTIM].current == p && tb_top.h.s_axis_tvalid[VICTIM] === 1'b1) begin
        if (offered < 0) offered = tb_top.h.cycle;
        if (tb_top.h.s_axis_tready[VICTIM] !== 1'b1) begin
          held++;
          waits = {waits, $sformatf(" beat %0d in cycle %0d", tb_top.h.drv[VICTIM].beat, tb_top.h.cycle)};
        end
      end
      @(posedge tb_top.h.clk);
      #1;
      waited++;
    end
    if (offered < 0)
      tb_top.h.sb.error($sformatf("ep%0d: %s never offered in %0d cycles", VICTIM, what,
                                  WATCH_CYCLES));
    else if (p.accept_time == 0)
      tb_top.h.sb.error($sformatf("ep%0d: %s offered at cycle %0d and not taken in %0d cycles",
                                  VICTIM, what, offered, WATCH_CYCLES));
    else
      $display("ep%0d: %s offered at cycle %0d, taken at cycle %0d, %0d cycles held", VICTIM, what,
               offered, p.accept_time, held);
    if (held != 0)
      tb_top.h.sb.error($sformatf("ep%0d: s_axis_tready held low for %0d cycles on the %s:%s",
                                  VICTIM, held, what, waits));
  endtask

  initial if (tb_top.h.selected("top_sched_behind_full")) begin
    longint stored;
    longint sent_before;
    int dst;
    bit [31:0] runts_before;
    bit [31:0] runts_after;
    bit [31:0] caps_before;
    bit [31:0] caps_after;
    int runts_expected;
    int caps_expected;
    rsf_packet sched_alone;
    rsf_packet runt;
    rsf_packet sched_behind;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 400_000;
    tb_top.env.setup();
    tb_top.h.write_reg(VICTIM, RSF_REG_VOQ_CAP, VOQ_CAP);
    for (int p = 0; p < TB_NUM_PLANES; p++) tb_top.h.plane[p].log_headers = 1;

    // The peers stop taking m_axis, so their windows fill and they grant nothing more
    for (int e = 0; e < TB_NUM_EP; e++) if (e != VICTIM) tb_top.h.mon[e].ready_pct = 0;
    dst = 1;
    while (accepted_cells - credit_cells_sent() + BIG_CELLS <= TARGET_CELLS / 2) begin
      send_credit(BIG_BYTES, dst);
      dst = dst % (TB_NUM_EP - 1) + 1;
    end
    wait_no_grants();

    // Fill to the target with packets of known size
    stored = accepted_cells - credit_cells_sent();
    while (stored + BIG_CELLS <= TARGET_CELLS) begin
      send_credit(BIG_BYTES, dst);
      dst = dst % (TB_NUM_EP - 1) + 1;
      stored = accepted_cells - credit_cells_sent();
    end
    while (stored < TARGET_CELLS) begin
      send_credit(RSF_MIN_PKT_BYTES, dst);
      stored = accepted_cells - credit_cells_sent();
    end
    tb_top.h.wait_cycles(SETTLE_CYCLES);
    stored = accepted_cells - credit_cells_sent();
    $display("ep%0d: %0d cells stored in the cell buffer at cycle %0d", VICTIM, stored, tb_top.h.cycle);
    if (stored != TARGET_CELLS)
      tb_top.h.sb.error($sformatf("ep%0d: %0d cells stored, the test needs %0d", VICTIM, stored,
                                  TARGET_CELLS));

    // Ingress checks on, so the runt below is predicted
    for (int e = 0; e < TB_NUM_EP; e++) begin
      tb_top.h.model.ing_ep_count[e] = tb_top.h.cfg.num_ep;
      tb_top.h.model.ing_peer_en[e]  = (1 << tb_top.h.cfg.num_ep) - 1;
    end
    tb_top.h.model.ing_checks = 1;
    tb_top.h.read_reg(VICTIM, RSF_REG_DROP_BASE + 16'(4 * RSF_DROP_ING_RUNT), runts_before);
    tb_top.h.read_reg(VICTIM, RSF_REG_DROP_BASE + 16'(4 * RSF_DROP_ING_SCHED_CAP), caps_before);
    runts_expected = tb_top.h.model.exp_drop[VICTIM][RSF_DROP_ING_RUNT];
    caps_expected  = tb_top.h.model.exp_drop[VICTIM][RSF_DROP_ING_SCHED_CAP];
    sent_before = credit_cells_sent();

    // A scheduled packet straight onto the full buffer
    sched_alone = tb_top.h.drv[VICTIM].send(dst, tb_top.env.SCHED_CLASS, RSF_MIN_PKT_BYTES);
    watch(sched_alone, "scheduled packet alone");

    // A runt credit packet is taken whole at any fill, so the scheduled packet behind it meets the
    // port right after a credit cell that had no room
    runt = tb_top.h.drv[VICTIM].send(dst, CREDIT_CLASS, RUNT_BYTES);
    sched_behind = tb_top.h.drv[VICTIM].send(dst, tb_top.env.SCHED_CLASS, RSF_MIN_PKT_BYTES);
    watch(runt, "runt credit packet");
    watch(sched_behind, "scheduled packet behind the runt");

    // The buffer must have stayed full for the case to count
    tb_top.h.wait_cycles(SETTLE_CYCLES);
    if (credit_cells_sent() != sent_before)
      tb_top.h.sb.error($sformatf("ep%0d sent %0d credit cells while the scheduled packets were offered",
                                  VICTIM, credit_cells_sent() - sent_before));

    // Both scheduled packets dropped at tlast for want of room, the runt as a runt
    if (sched_alone.accept_time != 0) void'(tb_top.h.model.take_sched_cap_drop(sched_alone));
    if (sched_behind.accept_time != 0) void'(tb_top.h.model.take_sched_cap_drop(sched_behind));
    tb_top.h.read_reg(VICTIM, RSF_REG_DROP_BASE + 16'(4 * RSF_DROP_ING_RUNT), runts_after);
    tb_top.h.read_reg(VICTIM, RSF_REG_DROP_BASE + 16'(4 * RSF_DROP_ING_SCHED_CAP), caps_after);
    runts_expected = tb_top.h.model.exp_drop[VICTIM][RSF_DROP_ING_RUNT] - runts_expected;
    caps_expected  = tb_top.h.model.exp_drop[VICTIM][RSF_DROP_ING_SCHED_CAP] - caps_expected;
    $display("ep%0d: ING_RUNT rose by %0d, ING_SCHED_CAP by %0d (model %0d and %0d)", VICTIM,
             runts_after - runts_before, caps_after - caps_before, runts_expected, caps_expected);
    if (runts_after - runts_before != runts_expected || caps_after - caps_before != caps_expected)
      tb_top.h.sb.error($sformatf("ep%0d: ING_RUNT rose by %0d and ING_SCHED_CAP by %0d, model expects %0d and %0d",
                                  VICTIM, runts_after - runts_before, caps_after - caps_before,
                                  runts_expected, caps_expected));
    if (caps_expected != 2)
      tb_top.h.sb.error($sformatf("ep%0d: %0d of the 2 scheduled packets were taken and dropped",
                                  VICTIM, caps_expected));
    tb_top.h.finish("top_sched_behind_full");
  end
endmodule
