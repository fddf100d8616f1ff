// A source restarts while a destination still holds its old stamps, then a slow plane returns to it

module tb_top_restart_old_stamps;
  import rsf_tb_pkg::*;

  localparam int DEST = 0;
  localparam int SOURCE = 1;
  localparam int PLANE = 2;
  localparam int ROUNDS = 8;
  localparam int FAST_MIN = 20;
  localparam int FAST_MAX = 30;
  localparam int SLOW_MIN = 190;
  localparam int SLOW_MAX = 200;
  localparam int MIN_LEN = 1024;
  localparam int MAX_LEN = 2048;
  localparam int QUEUE_DEPTH = 8;
  localparam int RESET_CYCLES = 40;
  localparam int SETTLE = 500;
  localparam int THREE_PLANE_RUN = 1_500;
  localparam int AFTER_RETURN = 4_000;
  localparam int DRAIN_STALL = 4_000;
  localparam int UP_LIMIT = 20_000;
  localparam bit [3:0] ALL_PLANES = 4'hF;
  localparam bit [3:0] NARROW = ALL_PLANES & ~(4'h1 << PLANE);
  localparam int STAMP_MOD = 1 << 24;

  // The source runs this long from its release before its link fails. Its stamps then stay
  // numerically above those its next life sends until the plane is back.
  localparam int OLD_LIFE = 16_000;

  // Load from the source, on while loading is set
  bit load_start;
  bit loading;
  rsf_packet queued[$];

  function automatic void top_up();
    while (tb_top.h.drv[SOURCE].queue.size() < QUEUE_DEPTH)
    queued.push_back(tb_top.h.drv[SOURCE].send(DEST, $urandom_range(RSF_NUM_CLASSES - 1),
                                               $urandom_range(MAX_LEN, MIN_LEN)));
  endfunction

  initial begin
    wait (load_start);
    forever begin
      if (loading) top_up();
      tb_top.h.wait_cycles(16);
    end
  end

  // Cells from the source at the destination's receive pins
  int rx_beat[TB_NUM_PLANES];
  bit [63:0] rx_hdr[TB_NUM_PLANES];
  bit [RSF_CELL_BITS-1:0] rx_payload[TB_NUM_PLANES];
  int newest_stamp[TB_NUM_PLANES];
  bit newest_valid[TB_NUM_PLANES];

  // What the plane brings once it is back at the source
  bit returned;
  longint wide_at;
  longint data_at;
  longint first_at;
  int first_stamp;
  int first_kind;
  int plane_cells;
  int early_cells;

  // Cells the source puts on plane 2 toward the destination once it is back. Stamps of credit
  // cells stay in in_plane until the destination receives them.
  int tx_beat;
  bit [63:0] tx_hdr;
  int in_plane[$];
  longint plane_sent_at;
  int held_ctrl;
  int overtakes;
  longint overtaken_at;

  function automatic void received(int plane, longint now);
    rsf_hdr_t h = rsf_decode_hdr(rx_hdr[plane]);
    if (h.src != SOURCE || (h.kind != RSF_KIND_CREDIT && h.kind != RSF_KIND_CTRL)) return;

    if (returned) begin
      if (plane != PLANE && h.kind == RSF_KIND_CTRL && wide_at < 0 &&
          !rx_payload[plane][RSF_CTL_CLOSE] && rx_payload[plane][RSF_CTL_TXMASK_LO+PLANE])
        wide_at = now;
      if (plane != PLANE && h.kind == RSF_KIND_CREDIT && data_at < 0) data_at = now;

      // a later credit cell passes one still in plane 2 while only the old stamp is known there
      if (plane != PLANE && h.kind == RSF_KIND_CREDIT && wide_at >= 0 && first_at < 0 &&
          in_plane.size() != 0 && stamp_after(h.stamp, in_plane[0])) begin
        if (overtaken_at < 0) overtaken_at = now;
        overtakes++;
      end

      if (plane == PLANE && first_at < 0) begin
        first_at = now;
        first_stamp = h.stamp;
        first_kind = h.kind;
      end
      if (plane == PLANE && h.kind == RSF_KIND_CREDIT) begin
        plane_cells++;
        if (in_plane.size() == 0 || in_plane[0] != h.stamp)
          tb_top.h.sb.error($sformatf("ep%0d received a credit cell stamped %06x on plane %0d that ep%0d was not seen to send there",
                                      DEST, h.stamp, PLANE, SOURCE));
        else void'(in_plane.pop_front());
      end
    end else if (plane == PLANE) early_cells++;

    newest_stamp[plane] = h.stamp;
    newest_valid[plane] = 1;
  endfunction

  always @(posedge tb_top.h.clk) begin
    for (int p = 0; p < TB_NUM_PLANES; p++) begin
      automatic bit [31:0] word = tb_top.h.pl_rx_data[DEST][RSF_LINK_W*p+:RSF_LINK_W];
      if (tb_top.h.pl_rx_valid[DEST][p] !== 1'b1) begin
        rx_beat[p] = 0;
        continue;
      end
      if (rx_beat[p] < RSF_HDR_BEATS) rx_hdr[p][32*(1-rx_beat[p])+:32] = word;
      else rx_payload[p][32*(rx_beat[p]-RSF_HDR_BEATS)+:32] = word;
      rx_beat[p]++;
      if (rx_beat[p] == RSF_CELL_BEATS) begin
        rx_beat[p] = 0;
        received(p, tb_top.h.cycle);
      end
    end
  end

  // Headers leaving the source on plane 2
  // Its control cells to the destination are dropped in the plane until its first credit cell
  // there has left. The join then completes through the echo on the fast planes, and the first
  // cell of the new life that reaches the destination on plane 2 is a credit cell.
  always @(posedge tb_top.h.clk) begin
    if (tb_top.h.pl_tx_valid[SOURCE][PLANE] !== 1'b1) tx_beat = 0;
    else begin
      if (tx_beat < RSF_HDR_BEATS)
        tx_hdr[32*(1-tx_beat)+:32] = tb_top.h.pl_tx_data[SOURCE][RSF_LINK_W*PLANE+:RSF_LINK_W];
      tx_beat++;
      if (tx_beat == RSF_HDR_BEATS && returned) sent(rsf_decode_hdr(tx_hdr), tb_top.h.cycle);
      if (tx_beat == RSF_CELL_BEATS) tx_beat = 0;
    end
  end

  function automatic void sent(rsf_hdr_t h, longint now);
    if (h.dst != DEST) return;
    if (h.kind == RSF_KIND_CTRL && tb_top.h.plane[PLANE].ctrl_hold[SOURCE][DEST]) held_ctrl++;
    if (h.kind != RSF_KIND_CREDIT) return;
    if (plane_sent_at < 0) begin
      plane_sent_at = now;
      tb_top.h.plane[PLANE].resume_ctrl(SOURCE, DEST, 0, now);
    end
    in_plane.push_back(h.stamp);
  endfunction

  // a is sent after b under the half-range rule
  function automatic bit stamp_after(int a, int b);
    int distance = (a - b) & (STAMP_MOD - 1);
    return distance != 0 && distance < STAMP_MOD / 2;
  endfunction

  task automatic plane_state(int ep, output bit [3:0] up);
    bit [31:0] status;
    tb_top.h.read_reg(ep, RSF_REG_STATUS, status);
    up = status[RSF_STATUS_PLANE_UP_HI:RSF_STATUS_PLANE_UP_LO];
  endtask

  task automatic check_no_down(int ep, string when);
    bit [31:0] status;
    tb_top.h.read_reg(ep, RSF_REG_INT_STATUS, status);
    if (status[RSF_INT_PLANE_DOWN])
      tb_top.h.sb.error($sformatf("ep%0d: a plane went down %s (INT_STATUS %08x)", ep, when, status));
  endtask

  // Ends when every packet is out or deliveries stop for DRAIN_STALL cycles
  task automatic drain();
    longint last_count = tb_top.h.sb.delivered_count;
    longint last_move = tb_top.h.cycle;
    while ((!tb_top.h.drv[SOURCE].idle() || tb_top.h.model.outstanding_required() != 0) &&
           tb_top.h.cycle - last_move < DRAIN_STALL) begin
      tb_top.h.wait_cycles(64);
      if (tb_top.h.sb.delivered_count != last_count) begin
        last_count = tb_top.h.sb.delivered_count;
        last_move  = tb_top.h.cycle;
      end
    end
  endtask

  int total_packets;
  int total_lost;
  int exposed_rounds;

  task automatic run_round(int round, ref longint life_start);
    longint kill_at;
    longint release_cycle;
    longint start;
    longint exposed;
    bit [3:0] up;
    int old_stamp;
    bit old_valid;
    int window_base;
    int gap_base;
    int window_end;
    int gap_end;
    int packets = 0;
    int delivered = 0;
    int lost = 0;
    int plane_lost = 0;

    // old life on four fast planes
    while (tb_top.h.cycle < life_start + OLD_LIFE) tb_top.h.wait_cycles(16);
    tb_top.h.write_reg(DEST, RSF_REG_INT_STATUS, '1);

    // plane 2 fails toward the source only
    kill_at = tb_top.h.cycle;
    tb_top.h.plane[PLANE].kill_link(SOURCE, 1);
    start = tb_top.h.cycle;
    do begin
      tb_top.h.wait_cycles(64);
      plane_state(SOURCE, up);
    end while (up[PLANE] && tb_top.h.cycle - start < 4 * tb_top.h.cfg.ka_timeout);
    if (up[PLANE])
      tb_top.h.sb.error($sformatf("round %0d: ep%0d still holds plane %0d up %0d cycles after its link died",
                                  round, SOURCE, PLANE, tb_top.h.cycle - kill_at));
    tb_top.h.wait_cycles(SETTLE);

    // source reset with its old stamps still at the destination
    old_stamp = newest_stamp[PLANE];
    old_valid = newest_valid[PLANE];
    early_cells = 0;
    tb_top.h.reset_endpoint(SOURCE, RESET_CYCLES, release_cycle);
    $display("round %0d: ep%0d lost plane %0d at cycle %0d, send time about %0d, reset until %0d",
             round, SOURCE, PLANE, kill_at, kill_at - life_start, release_cycle);
    life_start = release_cycle;
    tb_top.h.configure(SOURCE, ALL_PLANES);
    tb_top.h.enable(SOURCE);
    tb_top.h.wait_planes(SOURCE, NARROW, UP_LIMIT);
    tb_top.h.wait_cycles(THREE_PLANE_RUN);

    // the source goes idle, and plane 2 returns to it slow
    loading = 0;
    drain();
    if (!old_valid || early_cells != 0)
      tb_top.h.sb.error($sformatf("round %0d: ep%0d has %0d cells on plane %0d since its reset, and %s stamp before it",
                                  round, DEST, early_cells, PLANE, old_valid ? "a" : "no"));
    tb_top.h.read_drop(DEST, RSF_DROP_ROB_WINDOW, window_base);
    tb_top.h.read_drop(DEST, RSF_DROP_RSM_GAP, gap_base);
    tb_top.h.plane[PLANE].lat_min = SLOW_MIN;
    tb_top.h.plane[PLANE].lat_max = SLOW_MAX;
    wide_at = -1;
    data_at = -1;
    first_at = -1;
    plane_cells = 0;
    in_plane.delete();
    plane_sent_at = -1;
    held_ctrl = 0;
    overtakes = 0;
    overtaken_at = -1;
    tb_top.h.plane[PLANE].ctrl_hold[SOURCE][DEST] = 1;
    returned = 1;
    tb_top.h.plane[PLANE].revive_link(SOURCE);

    // Full load again once the wider tx_mask has reached the destination on a fast plane, so
    // that the data on plane 2 follows the mask
    start = tb_top.h.cycle;
    while (wide_at < 0 && first_at < 0 && tb_top.h.cycle - start < UP_LIMIT) tb_top.h.wait_cycles(1);
    loading = 1;
    top_up();
    tb_top.h.wait_planes(SOURCE, ALL_PLANES, UP_LIMIT);
    tb_top.h.write_reg(SOURCE, RSF_REG_INT_STATUS, '1);
    tb_top.h.wait_cycles(AFTER_RETURN);
    tb_top.h.plane[PLANE].resume_ctrl(SOURCE, DEST, 0, tb_top.h.cycle);
    check_no_down(SOURCE, "after plane 2 came back");
    check_no_down(DEST, "during the round");
    plane_state(DEST, up);
    if (up != ALL_PLANES)
      tb_top.h.sb.error($sformatf("round %0d: ep%0d has planes %x up", round, DEST, up));

    // every packet the source took in since its release
    loading = 0;
    drain();
    returned = 0;
    tb_top.h.read_drop(DEST, RSF_DROP_ROB_WINDOW, window_end);
    tb_top.h.read_drop(DEST, RSF_DROP_RSM_GAP, gap_end);
    foreach (queued[i]) begin
      rsf_packet p = queued[i];
      if (p.accept_time <= life_start) continue;
      packets++;
      if (p.deliver_time != 0) delivered++;
      else if (p.must_lose) plane_lost++;
      else lost++;
    end
    queued.delete();
    total_packets += packets;
    total_lost += lost;

    // Cycles from the first credit cell that passed one still in plane 2, with the wider mask
    // known and only the old stamp from plane 2, to the first new cell there
    exposed = overtaken_at < 0 || first_at < 0 ? 0 : first_at - overtaken_at;
    if (exposed > 0) exposed_rounds++;
    $display("round %0d: ep%0d newest stamp from ep%0d on plane %0d was %06x from the old life, first new cell (kind %0d) arrived at cycle %0d stamped %06x",
             round, DEST, SOURCE, PLANE, old_stamp, first_kind, first_at, first_stamp);
    $display("round %0d: wider tx_mask arrived on another plane at cycle %0d, first new data at %0d, first credit cell sent on plane %0d at %0d, %0d control cells held there before it",
             round, wide_at, data_at, PLANE, plane_sent_at, held_ctrl);
    $display("round %0d: %0d credit cells passed one in plane %0d, %0d cycles exposed, %0d credit cells on plane %0d",
             round, overtakes, PLANE, exposed, plane_cells, PLANE);
    $display("round %0d: %0d packets of the new life, %0d delivered, %0d lost, %0d lost in a dead plane, ROB_WINDOW +%0d, RSM_GAP +%0d",
             round, packets, delivered, lost, plane_lost, window_end - window_base,
             gap_end - gap_base);

    // the round must set up the hazard
    if (first_at < 0 || plane_cells == 0)
      tb_top.h.sb.error($sformatf("round %0d: no credit cell of ep%0d reached ep%0d on plane %0d",
                                  round, SOURCE, DEST, PLANE));
    else if (!stamp_after(old_stamp, first_stamp))
      tb_top.h.sb.error($sformatf("round %0d: old stamp %06x does not read as after the new stamp %06x, so the round cannot show the fault",
                                  round, old_stamp, first_stamp));

    // no cell of the new life may be skipped while its plane is up
    if (lost != 0)
      tb_top.h.sb.error($sformatf("round %0d: %0d packets of ep%0d's new life lost with every plane up at both ends",
                                  round, lost, SOURCE));
    if (window_end != window_base || gap_end != gap_base)
      tb_top.h.sb.error($sformatf("round %0d: ep%0d counted %0d ROB_WINDOW and %0d RSM_GAP drops after plane %0d came back",
                                  round, DEST, window_end - window_base, gap_end - gap_base, PLANE));

    // four fast planes again for the next old life
    tb_top.h.plane[PLANE].lat_min = FAST_MIN;
    tb_top.h.plane[PLANE].lat_max = FAST_MAX;
    loading = 1;
  endtask

  initial if (tb_top.h.selected("top_restart_old_stamps")) begin
    longint life_start;

    tb_top.h.wait_cycles(1);
    life_start = 0;
    tb_top.h.cfg.watchdog_cycles = 400_000;
    tb_top.h.cfg.num_ep = 2;
    for (int p = 0; p < TB_NUM_PLANES; p++) begin
      tb_top.h.plane[p].lat_min = FAST_MIN;
      tb_top.h.plane[p].lat_max = FAST_MAX;
    end
    tb_top.h.bring_up();
    loading = 1;
    load_start = 1;

    for (int round = 0; round < ROUNDS; round++) run_round(round, life_start);

    $display("%0d rounds, %0d exposed, %0d packets of new lives, %0d lost", ROUNDS, exposed_rounds,
             total_packets, total_lost);
    if (exposed_rounds < ROUNDS / 2)
      tb_top.h.sb.error($sformatf("only %0d of %0d rounds had a credit cell pass one waiting on plane %0d with the wider tx_mask known and only the old stamp from the plane",
                                  exposed_rounds, ROUNDS, PLANE));

    loading = 0;
    tb_top.h.wait_quiescent(100_000, 2 * tb_top.h.cfg.refresh + 512);
    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_restart_old_stamps");
  end
endmodule
