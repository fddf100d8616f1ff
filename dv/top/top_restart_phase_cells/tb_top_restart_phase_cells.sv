// One plane restarts at every phase of a slot while the endpoint sends scheduled, credit and control cells

module tb_top_restart_phase_cells;
  import rsf_tb_pkg::*;

  localparam int VICTIM = 2;
  localparam int PARTNER = 0;
  localparam int PLANE = 1;
  localparam int TIMEOUT_BASE = 1_024;
  localparam int AFTER_DOWN = 400;
  localparam int UP_LIMIT = 20_000;
  localparam int UP_CYCLES = 2_000;
  localparam int QUEUE_DEPTH = 6;
  localparam int SCHED_BACKLOG = 24;
  localparam int KA_RUN = 4;
  localparam int MIN_SCHED_CELLS = 1_000;
  localparam int MAX_REPORTS = 5;
  localparam bit [15:0] CREDIT_EP = 16'hE;
  localparam bit [3:0] CREDIT_CLASSES = 4'h7;
  localparam int HOST_GAP_PCT = 60;

  // The plane model knows the down cycle to within this many cycles
  localparam int DOWN_SLACK = 2;

  // A miss is counted near its slot's choice, so slots this close to a counter read are taken
  // either way. A packet counts as queued for a slot once ingress took its last beat VOQ_LEAD
  // cycles before the slot's first beat.
  localparam int READ_BAND = 10;
  localparam int VOQ_LEAD = 24;

  bit watching;
  bit muted;

  // Every cell the victim starts on the plane is printed with +trace_restart
  bit trace_cells;
  longint unmute_at = -1;

  // Returned keepalives on the plane, and the down window in which only keepalives may start
  int rx_beat;
  bit [31:0] rx_word0;
  bit [31:0] rx_payload0;
  int ka_run;
  int ka_rx_last;
  bit ka_rx_valid;
  longint down_from = -1;
  longint run_done = -1;
  int ka_timeout = RSF_DEF_KA_TIMEOUT;

  // Sequence and count checks on the victim's own cells
  int sched_next;
  bit sched_valid;
  int ctl_next[TB_NUM_EP];
  bit ctl_valid[TB_NUM_EP];
  int ka_tx_last[TB_NUM_PLANES];
  bit ka_tx_valid[TB_NUM_PLANES];

  int sched_skips;
  int far_skips;
  int ctl_skips;
  int ka_skips;
  int down_plane_cells;
  int phase_hits[RSF_SLOT_CYCLES];
  longint last_down = -1;
  int quiet_downs;
  longint ka_sent_last = -1;
  int credit_peak;

  // Calendar slots of the scheduled flow on every plane, judged from the wire
  longint slot_anchor[TB_NUM_PLANES];
  longint slot_next[TB_NUM_PLANES];
  bit slot_used[longint];
  longint flow_starts[$];
  rsf_packet fed[$];
  longint skip_after[$];
  longint skip_before[$];
  int skip_count[$];
  longint count_from = -1;
  longint sure_from = -1;
  longint sure_to = -1;
  longint count_to = -1;
  int slots_sent;
  int slots_empty;
  int slots_unsure;
  int slots_idle;
  int off_grid;

  function automatic void report(ref int count, input string msg);
    count++;
    if (count <= MAX_REPORTS) tb_top.h.sb.error(msg);
  endfunction

  function automatic int grid_phase(longint at);
    longint offset = (tb_top.h.model.time_at(at) - tb_top.h.model.tb_load) % RSF_SLOT_CYCLES;
    return offset < 0 ? int'(offset) + RSF_SLOT_CYCLES : int'(offset);
  endfunction

  // A keepalive of the victim came back on the plane
  function automatic void returned(longint now);
    int count = rx_payload0[RSF_KA_COUNT_HI:RSF_KA_COUNT_LO];
    if (rx_word0[RSF_HDR_KIND_HI-32:RSF_HDR_KIND_LO-32] != RSF_KIND_KEEPALIVE ||
        rx_word0[RSF_HDR_SRC_HI-32:RSF_HDR_SRC_LO-32] != VICTIM ||
        rx_word0[RSF_HDR_DST_HI-32:RSF_HDR_DST_LO-32] != VICTIM ||
        rx_payload0[RSF_KA_PLANE_HI:RSF_KA_PLANE_LO] != PLANE)
      return;
    if (ka_rx_valid && count == ((ka_rx_last + 1) & 16'hFFFF)) ka_run++;
    else ka_run = 1;
    ka_rx_last  = count;
    ka_rx_valid = 1;
    if (ka_run >= KA_RUN && down_from >= 0 && run_done < 0) run_done = now;
  endfunction

  // Cells the victim sent, in the order of their beat 0
  function automatic void sent(rsf_cell item, longint start);
    rsf_hdr_t h = rsf_decode_hdr(item.hdr);
    int plane = item.in_plane;
    bit down_plane = plane == PLANE && down_from >= 0 && start > down_from &&
        (run_done < 0 || start <= run_done);

    if (trace_cells && plane == PLANE)
      $display("restart trace %0d: kind %0d to ep%0d seq %0d, muted %0d, receive side silent %0d",
               start, h.kind, h.dst, h.seq, muted, start - tb_top.h.plane[PLANE].rx_last[VICTIM]);

    case (h.kind)
      RSF_KIND_KEEPALIVE: begin
        int count = item.payload[RSF_KA_COUNT_HI:RSF_KA_COUNT_LO];
        if (ka_tx_valid[plane] && count != ((ka_tx_last[plane] + 1) & 16'hFFFF))
          report(ka_skips, $sformatf(
                 "ep%0d: keepalive count on plane %0d went from %0d to %0d in cycle %0d, so a counted keepalive never left",
                 VICTIM, plane, ka_tx_last[plane], count, start));
        ka_tx_last[plane]  = count;
        ka_tx_valid[plane] = 1;
        if (plane == PLANE) ka_sent_last = start;
        return;
      end

      RSF_KIND_CTRL: begin
        if (!item.payload[RSF_CTL_CLOSE]) begin
          if (ctl_valid[h.dst] && h.seq != ctl_next[h.dst])
            report(ctl_skips, $sformatf(
                   "ep%0d: control cell to ep%0d on plane %0d in cycle %0d has sequence %0d, expected %0d, so a control cell counted as sent never left",
                   VICTIM, h.dst, plane, start, h.seq, ctl_next[h.dst]));
          ctl_next[h.dst]  = (h.seq + 1) % TB_SEQ_MOD;
          ctl_valid[h.dst] = 1;
        end else return;
      end

      RSF_KIND_SCHED: begin
        if (h.dst == PARTNER && h.cls == tb_top.env.SCHED_CLASS) begin
          // A skip is a cell dropped at its load, so the plane must have gone down after the
          // flow's previous cell
          if (sched_valid && h.seq != sched_next) begin
            longint previous = flow_starts.size() != 0 ? flow_starts[$] : -1;
            sched_skips += rsf_seq_diff(h.seq, sched_next);
            skip_after.push_back(previous);
            skip_before.push_back(start);
            skip_count.push_back(rsf_seq_diff(h.seq, sched_next));
            if (last_down < 0 || previous < 0 || last_down + DOWN_SLACK <= previous ||
                last_down - DOWN_SLACK >= start)
              report(far_skips, $sformatf(
                     "ep%0d: scheduled flow to ep%0d c%0d skipped sequence %0d to %0d between cycles %0d and %0d, but plane %0d last went down in cycle %0d",
                     VICTIM, PARTNER, h.cls, sched_next, h.seq, previous, start, PLANE, last_down));
            else
              $display("ep%0d: scheduled sequence %0d to %0d skipped before cycle %0d, %0d cycles after the down of plane %0d",
                       VICTIM, sched_next, h.seq, start, start - last_down, PLANE);
          end
          sched_next  = (h.seq + 1) % TB_SEQ_MOD;
          sched_valid = 1;
          slot_taken(plane, start);
        end
      end

      default: ;
    endcase

    if (down_plane)
      report(down_plane_cells, $sformatf(
             "ep%0d: kind %0d cell started on plane %0d in cycle %0d, after the plane went down near cycle %0d and before four keepalives came back",
             VICTIM, h.kind, PLANE, start, down_from - DOWN_SLACK));
  endfunction

  function automatic int slot_period(int plane);
    return plane == PLANE ? 2 * RSF_SLOT_CYCLES : 8 * RSF_SLOT_CYCLES;
  endfunction

  function automatic void slot_taken(int plane, longint start);
    flow_starts.push_back(start);
    slot_used[4*start+plane] = 1;
    if (slot_anchor[plane] < 0) slot_anchor[plane] = start;
    else if ((start - slot_anchor[plane]) % slot_period(plane) != 0)
      report(off_grid, $sformatf(
             "ep%0d: scheduled cell on plane %0d in cycle %0d is off the slot grid of cycle %0d",
             VICTIM, plane, start, slot_anchor[plane]));
  endfunction

  // Cells of the flow accepted by ingress by cycle at, less those sent before the slot and those
  // dropped at a load that may (least) or must (most) lie before it
  function automatic int voq_cells(longint slot, longint at, bit least);
    int total = 0;
    foreach (fed[i])
    if (fed[i].accept_time > 0 && fed[i].accept_time <= at)
      total += (fed[i].len + RSF_CELL_BYTES - 1) / RSF_CELL_BYTES;
    foreach (tb_top.h.model.sched_list[i]) begin
      rsf_sched_cell c = tb_top.h.model.sched_list[i];
      if (c.src == VICTIM && c.dst == PARTNER && c.cls == tb_top.env.SCHED_CLASS && c.sent < slot)
        total--;
    end
    foreach (skip_count[i])
    if (least ? skip_after[i] < slot : skip_before[i] < slot) total -= skip_count[i];
    return total;
  endfunction

  // Every calendar slot with the flow's VOQ holding a scheduled packet sends its cell or counts
  // one TX_SCHED_MISS. The calendar keeps the slots of different planes more than 8 cycles
  // apart, so no slot falls in the pause behind a last cell, which the count may or may not take.
  function automatic void judge_slot(int plane, longint slot);
    bit used = slot_used.exists(4 * slot + plane);
    if (used) slot_used.delete(4 * slot + plane);
    if (count_from < 0 || slot < count_from || (count_to >= 0 && slot > count_to)) return;
    if (used) slots_sent++;
    else if (voq_cells(slot, slot, 0) <= 0) slots_idle++;
    else if (slot > sure_from && (sure_to < 0 || slot < sure_to) &&
             voq_cells(slot, slot - VOQ_LEAD, 1) > 0)
      slots_empty++;
    else slots_unsure++;
  endfunction

  always @(posedge tb_top.h.clk) begin
    if (watching) begin
      automatic longint now = tb_top.h.cycle;
      automatic bit [31:0] word = tb_top.h.pl_rx_data[VICTIM][RSF_LINK_W*PLANE+:RSF_LINK_W];
      automatic longint silent = now - tb_top.h.plane[PLANE].rx_last[VICTIM];
      rsf_cell cells[$];
      longint starts[$];

      if (tb_top.h.pl_rx_valid[VICTIM][PLANE] === 1'b1) begin
        if (rx_beat == 0) rx_word0 = word;
        if (rx_beat == RSF_HDR_BEATS) rx_payload0 = word;
        rx_beat++;
        if (rx_beat == RSF_CELL_BEATS) begin
          rx_beat = 0;
          returned(now);
        end
      end else rx_beat = 0;

      // the down, from the receive silence
      if (silent == ka_timeout - DOWN_SLACK) begin
        down_from = now + 2 * DOWN_SLACK;
        run_done = -1;
        ka_run = 0;
      end
      if (silent == ka_timeout) last_down = now;
      if (silent <= 1 || tb_top.h.plane[PLANE].tx_late[VICTIM] > credit_peak)
        credit_peak = tb_top.h.plane[PLANE].tx_late[VICTIM];

      // Only the silences the test makes may take the plane down
      if (silent == ka_timeout && !muted)
        report(quiet_downs, $sformatf(
               "ep%0d: plane %0d heard nothing for KA_TIMEOUT (%0d cycles) by cycle %0d without a mute, its last keepalive on the plane left in cycle %0d and the pin model saw at most %0d link credits meanwhile",
               VICTIM, PLANE, ka_timeout, now, ka_sent_last, credit_peak));

      tb_top.h.take_sent(VICTIM, cells, starts);
      foreach (cells[i]) sent(cells[i], starts[i]);

      for (int p = 0; p < TB_NUM_PLANES; p++) begin
        if (slot_anchor[p] < 0) continue;
        if (slot_next[p] < 0) slot_next[p] = slot_anchor[p];
        while (slot_next[p] + RSF_CELL_BEATS + 2 <= now) begin
          judge_slot(p, slot_next[p]);
          slot_next[p] += slot_period(p);
        end
      end
    end
  end

  // Scheduled packets of one to three cells stay about SCHED_BACKLOG cells ahead of the calendar
  task automatic feed_sched();
    int queued = 0;
    int seen = 0;
    int scan = 0;
    while (tb_top.h.load_on) begin
      while (scan < tb_top.h.model.sched_list.size()) begin
        if (tb_top.h.model.sched_list[scan].src == VICTIM) seen++;
        scan++;
      end
      if (queued - seen < SCHED_BACKLOG) begin
        automatic int len = tb_top.env.sched_length(3);
        automatic rsf_packet p = tb_top.h.drv[VICTIM].send(PARTNER, tb_top.env.SCHED_CLASS, len);
        automatic int place = 0;

        // Ahead of the queued credit packets, so that the VOQ seldom runs dry and nearly every
        // slot either sends or counts a miss
        void'(tb_top.h.drv[VICTIM].queue.pop_back());
        while (place < tb_top.h.drv[VICTIM].queue.size() &&
               tb_top.h.drv[VICTIM].queue[place].cls == tb_top.env.SCHED_CLASS)
          place++;
        tb_top.h.drv[VICTIM].queue.insert(place, p);
        fed.push_back(p);
        queued += (len + RSF_CELL_BYTES - 1) / RSF_CELL_BYTES;
      end
      tb_top.h.wait_cycles(8);
    end
  endtask

  task automatic plane_up(output bit up, output longint seen);
    bit [31:0] status;
    tb_top.h.read_reg(VICTIM, RSF_REG_STATUS, status);
    up = status[RSF_STATUS_PLANE_UP_LO+PLANE];
    seen = tb_top.h.cycle;
  endtask

  initial if (tb_top.h.selected("top_restart_phase_cells")) begin
    bit up;
    longint seen;
    longint last_rx;
    longint start;
    int phase;
    int missing;
    bit [31:0] miss_start;
    bit [31:0] miss_end;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 900_000;
    trace_cells = $test$plusargs("trace_restart");
    tb_top.h.sb.sched_load_drops[VICTIM] = 1;
    foreach (slot_anchor[p]) begin
      slot_anchor[p] = -1;
      slot_next[p] = -1;
    end

    // The victim's cells on the plane must reach their peers before the control cells that take
    // the plane out of its masks, or the peers may skip them as lost. So the plane is fast, the
    // others slow, and the credit load stays well below the link rate.
    for (int p = 0; p < TB_NUM_PLANES; p++) begin
      tb_top.h.plane[p].lat_min = p == PLANE ? 20 : 80;
      tb_top.h.plane[p].lat_max = p == PLANE ? 30 : 100;
    end
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.drv[e].gap_pct = HOST_GAP_PCT;

    // Every other slot of the plane and every eighth slot of the others carry the victim's
    // scheduled cells to the partner, which gets no credit traffic, so no scheduled cell queues
    // behind credit cells inside a plane. Planes 0, 2 and 3 use slots 1, 3 and 5 of every eight.
    tb_top.env.delay = 1024;
    for (int p = 0; p < TB_NUM_PLANES; p++)
    for (int s = 0; s < RSF_SLOTS; s++)
    if (p == PLANE ? s % 2 == 0 : s % 8 == 2 * (p == 0 ? 0 : p - 1) + 1)
      tb_top.env.wanted[VICTIM].entry[p][s] = tb_top.env.entry(PARTNER, tb_top.env.SCHED_CLASS);
    tb_top.env.setup();
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.write_reg(e, RSF_REG_INT_STATUS, '1);

    fork
      tb_top.h.keep_loaded(CREDIT_EP, QUEUE_DEPTH, CREDIT_CLASSES);
    join_none
    tb_top.h.wait_cycles(64);
    fork
      feed_sched();
    join_none
    tb_top.h.wait_cycles(2_000);

    for (int p = 0; p < TB_NUM_PLANES; p++) begin
      tb_top.h.plane[p].log_in[VICTIM] = 1;
      tb_top.h.plane[p].watch_tx(VICTIM, tb_top.h.cycle);
    end
    watching = 1;

    // TX_SCHED_MISS is read once the slot grid of every plane is known
    start = tb_top.h.cycle;
    while ((slot_anchor[0] < 0 || slot_anchor[1] < 0 || slot_anchor[2] < 0 || slot_anchor[3] < 0) &&
           tb_top.h.cycle - start < UP_LIMIT)
      tb_top.h.wait_cycles(1);
    count_from = tb_top.h.cycle - READ_BAND;
    tb_top.h.read_reg(VICTIM, RSF_REG_DROP_BASE + 16'(4 * RSF_DROP_TX_SCHED_MISS), miss_start);
    sure_from = tb_top.h.cycle + READ_BAND;

    // Step n puts the down at phase n of the victim's slot grid
    for (int n = 0; n < RSF_SLOT_CYCLES; n++) begin
      tb_top.h.wait_cycles($urandom_range(RSF_SLOT_CYCLES * 8, 200));

      // The silence must start from a plane that is hearing something
      start = tb_top.h.cycle;
      while (tb_top.h.cycle - tb_top.h.plane[PLANE].rx_last[VICTIM] > 2 * RSF_CELL_BEATS &&
             tb_top.h.cycle - start < UP_LIMIT)
        tb_top.h.wait_cycles(1);

      // Nothing reaches the victim on the plane, while link credits flow both ways
      muted = 1;
      tb_top.h.plane[PLANE].out_mute[VICTIM] = 1;
      tb_top.h.wait_cycles(2 * RSF_CELL_BEATS);
      last_rx = tb_top.h.plane[PLANE].rx_last[VICTIM];
      ka_timeout = TIMEOUT_BASE +
          (n - grid_phase(last_rx + TIMEOUT_BASE) + RSF_SLOT_CYCLES) % RSF_SLOT_CYCLES;
      for (int p = 0; p < TB_NUM_PLANES; p++) tb_top.h.plane[p].ep_ka_timeout[VICTIM] = ka_timeout;
      tb_top.h.write_reg(VICTIM, RSF_REG_KA_TIMEOUT, ka_timeout);
      phase = grid_phase(last_rx + ka_timeout);
      phase_hits[phase]++;

      // The plane goes down after KA_TIMEOUT cycles of silence, not before
      start = tb_top.h.cycle;
      do begin
        tb_top.h.wait_cycles(16);
        plane_up(up, seen);
      end while (up && seen - last_rx < 2 * ka_timeout);
      if (up)
        tb_top.h.sb.error($sformatf("ep%0d: plane %0d still up %0d cycles after it went silent",
                                    VICTIM, PLANE, seen - last_rx));
      else if (seen < last_rx + ka_timeout - DOWN_SLACK)
        tb_top.h.sb.error($sformatf("ep%0d: plane %0d down in cycle %0d, only %0d cycles after it went silent (KA_TIMEOUT %0d)",
                                    VICTIM, PLANE, seen, seen - last_rx, ka_timeout));
      tb_top.h.wait_cycles(AFTER_DOWN);

      // The plane comes back only after four of the victim's keepalives returned in a row
      tb_top.h.plane[PLANE].out_mute[VICTIM] = 0;
      muted = 0;
      unmute_at = tb_top.h.cycle;
      do begin
        tb_top.h.wait_cycles(16);
        plane_up(up, seen);
      end while (!up && seen - unmute_at < UP_LIMIT);
      if (!up)
        tb_top.h.sb.error($sformatf("ep%0d: plane %0d not up %0d cycles after it could hear again",
                                    VICTIM, PLANE, seen - unmute_at));
      else if (run_done < 0 || run_done > seen)
        tb_top.h.sb.error($sformatf(
                          "ep%0d: plane %0d up by cycle %0d with %0d keepalives returned in a row since the down",
                          VICTIM, PLANE, seen, ka_run));
      $display("KA_TIMEOUT %0d: plane %0d silent from cycle %0d, down at slot phase %0d, %0d keepalives back in a row by cycle %0d, up by %0d with %0d link credits",
               ka_timeout, PLANE, last_rx, phase, KA_RUN, run_done, seen,
               tb_top.h.plane[PLANE].tx_late[VICTIM]);
      tb_top.h.wait_planes(VICTIM, 4'hF, UP_LIMIT);
      tb_top.h.wait_cycles(UP_CYCLES);
    end
    sure_to = tb_top.h.cycle - READ_BAND;
    tb_top.h.read_reg(VICTIM, RSF_REG_DROP_BASE + 16'(4 * RSF_DROP_TX_SCHED_MISS), miss_end);
    count_to = tb_top.h.cycle + READ_BAND;
    tb_top.h.wait_cycles(2 * RSF_CELL_BEATS + 2 * READ_BAND);
    watching = 0;

    // Each slot without its cell counts once, whether its cell stayed queued or was dropped
    $display("ep%0d: TX_SCHED_MISS rose by %0d over the sweep, %0d slots sent, %0d missed (%0d of them cells dropped at the load), %0d with an empty VOQ, %0d either way",
             VICTIM, miss_end - miss_start, slots_sent, slots_empty, sched_skips, slots_idle,
             slots_unsure);
    if (count_from < 0 || off_grid != 0)
      tb_top.h.sb.error("the slot grid of the scheduled flow is not known, so TX_SCHED_MISS is not checked");
    else if (miss_end - miss_start < slots_empty || miss_end - miss_start > slots_empty + slots_unsure)
      tb_top.h.sb.error($sformatf(
                        "ep%0d: TX_SCHED_MISS rose by %0d, but %0d slots went without their cell and %0d more may count",
                        VICTIM, miss_end - miss_start, slots_empty, slots_unsure));
    if (sched_skips != tb_top.h.sb.sched_skips[VICTIM])
      tb_top.h.sb.error($sformatf("ep%0d: %0d scheduled cells dropped at the load, the scoreboard took %0d",
                                  VICTIM, sched_skips, tb_top.h.sb.sched_skips[VICTIM]));

    missing = 0;
    foreach (phase_hits[i]) if (phase_hits[i] == 0) missing++;
    $display("ep%0d plane %0d: %0d downs, %0d slot phases missed, %0d cell starts watched, %0d without a link credit",
             VICTIM, PLANE, tb_top.h.plane[PLANE].tx_downs[VICTIM], missing,
             tb_top.h.plane[PLANE].tx_starts[VICTIM], tb_top.h.plane[PLANE].tx_bad_starts[VICTIM]);
    $display("ep%0d: %0d scheduled (%0d away from a down), %0d control and %0d keepalive numbers skipped, %0d cells on the down plane, %0d downs not made by the test",
             VICTIM, sched_skips, far_skips, ctl_skips, ka_skips, down_plane_cells, quiet_downs);
    if (missing != 0)
      tb_top.h.sb.error($sformatf("the downs missed %0d of the %0d slot phases", missing, RSF_SLOT_CYCLES));
    if (tb_top.h.plane[PLANE].tx_downs[VICTIM] != RSF_SLOT_CYCLES)
      tb_top.h.sb.error($sformatf("the pin model saw %0d silences of KA_TIMEOUT, %0d were made",
                                  tb_top.h.plane[PLANE].tx_downs[VICTIM], RSF_SLOT_CYCLES));
    for (int p = 0; p < TB_NUM_PLANES; p++) tb_top.h.plane[p].tx_watch[VICTIM] = 0;

    // Every grant the victim gave must still reach its source, so everything drains
    tb_top.h.load_on = 0;
    tb_top.h.wait_quiescent(300_000, 2 * tb_top.h.cfg.refresh + tb_top.env.delay + 1_024);
    tb_top.h.model.free_mask[VICTIM][RSF_DROP_TX_SCHED_MISS] = 1;
    tb_top.env.close("top_restart_phase_cells", 0, MIN_SCHED_CELLS);
  end
endmodule
