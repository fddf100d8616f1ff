// A scheduled packet offered right behind a credit packet that meets a nearly full cell buffer

module tb_top_sched_behind_full;
  import rsf_tb_pkg::*;

  localparam int VICTIM = 0;
  localparam int VOQ_CAP = 4_095;
  localparam int TARGET_CELLS = 2_046;
  localparam int BIG_CELLS = 23;
  localparam int BIG_BYTES = BIG_CELLS * RSF_CELL_BYTES;
  localparam int LAST_PACKET_BYTES = RSF_CELL_BYTES + 16;
  localparam int CREDIT_CLASS = 0;
  localparam int SETTLE_CYCLES = 3_000;
  localparam int HOLD_LIMIT = 16;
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

  initial if (tb_top.h.selected("top_sched_behind_full")) begin
    longint stored;
    longint offered;
    longint held;
    int dst;
    rsf_packet sched;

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

    // A credit packet with a short last cell, then a scheduled packet right behind it
    void'(tb_top.h.drv[VICTIM].send(dst, CREDIT_CLASS, LAST_PACKET_BYTES));
    sched = tb_top.h.drv[VICTIM].send(dst, tb_top.env.SCHED_CLASS, RSF_MIN_PKT_BYTES);
    offered = -1;
    held = 0;
    repeat (WATCH_CYCLES) begin
      @(posedge tb_top.h.clk);
      #1;
      if (tb_top.h.drv[VICTIM].current != sched || tb_top.h.s_axis_tvalid[VICTIM] !== 1'b1) continue;
      if (offered < 0) offered = tb_top.h.cycle;
      if (tb_top.h.s_axis_tready[VICTIM] === 1'b1) break;
      held++;
    end
    if (offered < 0)
      $display("ep%0d: the credit packet was held at the port, the scheduled packet was never offered",
               VICTIM);
    else $display("ep%0d: scheduled packet offered at cycle %0d, held for %0d cycles", VICTIM, offered,
                  held);
    if (held > HOLD_LIMIT)
      tb_top.h.sb.error($sformatf("ep%0d: s_axis_tready held low for %0d cycles on a scheduled packet behind a credit packet at a full buffer",
                                  VICTIM, held));
    tb_top.h.finish("top_sched_behind_full");
  end
endmodule
