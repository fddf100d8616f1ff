// A peer restarts while a source's slow plane comes back, so the peer's first echo meets a fresh epoch

module tb_top_echo_before_accept;
  import rsf_tb_pkg::*;

  localparam int PEER = 0;
  localparam int WARM_CYCLES = 3_000;
  localparam int RESET_CYCLES = 40;
  localparam int ACT_MARGIN = 64;
  localparam int DOWN_SETTLE = 300;
  localparam int JOIN_RUN = 3_000;
  localparam int UP_LIMIT = 20_000;
  localparam int MAX_TOGGLES = 10;
  localparam bit [3:0] ALL_PLANES = 4'hF;
  localparam int TRIGGER_CLASS = 3;
  localparam longint FOREVER = 64'sh7FFF_FFFF_FFFF_FFFF;

  // echo_valid, lane 4 bit 299, set once the peer has accepted a control cell of ours since its
  // reset or enable
  localparam int ECHO_VALID_BIT = 299;

  // The peer echoes 0 until it accepts a cell of ours, so the source must step from 7 to 0 as the
  // plane comes back
  localparam int RESET_ECHO = 0;
  localparam int LAST_EPOCH = (RESET_ECHO + 7) % 8;

  // Aims in cycles after the end of the peer's quiet period: the start of the source's sync
  // request, and its gain of the plane. The peer loads its first normal control cell about 40
  // cycles after the end, and that cell reaches the source about 45 cycles later, so a request
  // that leaves after the end and a gain before that arrival make the race. The first round
  // calibrates the delays, so it aims at the middle.
  localparam int NUM_ROUNDS = 12;
  localparam int REQUEST_AIMS[NUM_ROUNDS] = '{15, 5, 25, 5, 15, 25, 10, 20, 30, 0, 10, 20};
  localparam int GAIN_AIMS[NUM_ROUNDS] = '{40, 25, 45, 45, 55, 65, 30, 50, 60, 20, 40, 70};

  // Class 3 stays empty, so that one short packet of it makes the source send a request at once
  localparam int LOAD_DEST = PEER;
  localparam bit [3:0] LOAD_CLASSES = 4'h7;

  `include "top_slow_plane.svh"

  rsf_join_watch watch;

  // STATUS with the cycles around the read, so a change it shows lies in (first, last]
  task automatic sample_status(int ep, output bit [31:0] status, output longint first,
                               output longint last);
    first = tb_top.h.cycle;
    tb_top.h.read_reg(ep, RSF_REG_STATUS, status);
    last = tb_top.h.cycle;
  endtask

  task automatic wait_slow_up(bit up, longint limit);
    longint seen;
    tb_top.h.wait_plane_up(SOURCE, SLOW, up, limit, POLL, seen);
    if (seen < 0)
      tb_top.h.sb.error($sformatf("plane %0d never went %s at ep%0d", SLOW, up ? "up" : "down",
                                  SOURCE));
  endtask

  // The source's link from the slow plane fails, and the source takes the plane down
  task automatic take_down();
    tb_top.h.plane[SLOW].kill_link(SOURCE, 1);
    wait_slow_up(0, 4 * tb_top.h.cfg.ka_timeout);
  endtask

  // One down and up of the link, which steps the source's mask epoch. A cell loaded in the cycle
  // of the gain still shows the old epoch, so we wait for the second cell with the plane.
  task automatic toggle();
    longint start;
    take_down();
    tb_top.h.plane[SLOW].revive_link(SOURCE);
    wait_slow_up(1, 8 * tb_top.h.cfg.ka_timeout);
    start = tb_top.h.cycle;
    while (!(watch.in_mask && watch.join_cells >= 2) && tb_top.h.cycle - start < tb_top.h.cfg.refresh)
      tb_top.h.wait_cycles(1);
  endtask

  function automatic void withhold_fast(bit on);
    tb_top.h.drop_tx_mask(SOURCE, PEER, SLOW, ~(4'h1 << SLOW), on);
  endfunction

  function automatic bit reached_joined(longint since);
    foreach (watch.reach_end[i]) if (watch.reach_end[i] > since && watch.reach_joined[i]) return 1;
    return 0;
  endfunction

  // The peer had accepted a cell of the source with this epoch, or any cell when epoch is -1,
  // before it started the cell at start
  function automatic bit peer_had(int epoch, longint start);
    foreach (watch.reach_end[i])
    if (watch.reach_end[i] >= watch.dst_live && watch.reach_end[i] < start &&
        (epoch < 0 || watch.reach_epoch[i] == epoch))
      return 1;
    return 0;
  endfunction

  // Calibration, refined by every round
  longint quiet_adjust;
  longint release_delay = 80;
  longint trigger_delay = 30;
  int collisions;
  int full_races;
  int announce_collisions;

  task automatic race_round(int round, int request_aim, int gain_aim, bit forced);
    bit [31:0] status;
    longint reset_cycle;
    longint release_cycle;
    longint enable_cycle;
    longint active_low;
    longint active_high;
    longint quiet_low = -1;
    longint quiet_high = -1;
    longint gain_low = -1;
    longint gain_high = -1;
    longint predicted;
    longint hold_until;
    longint inject_at;
    longint request_at = -1;
    longint join_wait;
    longint first_cell = -1;
    int toggles = 0;
    int early_before;
    int joins_before;
    int first_normal = -1;
    int first_reach = -1;
    bit collision;
    bit full_race;
    int late_announces = 0;
    int window;
    int group;

    // Source at the last epoch before the reset echo, with its slow plane down
    while (watch.last_epoch != LAST_EPOCH && toggles < MAX_TOGGLES) begin
      toggle();
      toggles++;
    end
    if (watch.last_epoch != LAST_EPOCH)
      tb_top.h.sb.error($sformatf("round %0d: mask epoch of ep%0d is %0d after %0d plane returns",
                                  round, SOURCE, watch.last_epoch, toggles));
    take_down();
    tb_top.h.wait_cycles(DOWN_SETTLE);

    // The host goes idle first, so that the request packet enters the source at once
    load_on = 0;
    join_wait = tb_top.h.cycle;
    while (!tb_top.h.drv[SOURCE].idle() && tb_top.h.cycle - join_wait < UP_LIMIT) tb_top.h.wait_cycles(1);

    // The link is back at once, but what the plane returns to the source waits for the release
    watch.peer_reset();
    watch.clear_logs();
    watch.log_echoes = 1;
    watch.log_sends = 1;
    early_before = watch.early_joins;
    joins_before = watch.joins;
    tb_top.h.plane[SLOW].out_hold_until[SOURCE] = FOREVER;
    tb_top.h.plane[SLOW].revive_link(SOURCE);
    tb_top.h.plane[SLOW].log_in[SOURCE] = 1;
    reset_cycle = tb_top.h.cycle;
    tb_top.h.reset_endpoint(PEER, RESET_CYCLES, release_cycle);

    fork
      tb_top.h.track_restart(PEER, reset_cycle, ACT_MARGIN, 100_000);
      begin
        tb_top.h.configure(PEER, ALL_PLANES);
        tb_top.h.enable(PEER);
        enable_cycle = tb_top.h.cycle;

        // The quiet period counts from the first active plane
        do sample_status(PEER, status, active_low, active_high);
        while (status[RSF_STATUS_PLANE_ACT_HI:RSF_STATUS_PLANE_ACT_LO] == 0 &&
               tb_top.h.cycle - enable_cycle < UP_LIMIT);
        predicted = active_high + RSF_DEF_QUIET + quiet_adjust;
        hold_until = predicted + gain_aim - release_delay;
        if (hold_until < tb_top.h.cycle) hold_until = tb_top.h.cycle;
        tb_top.h.plane[SLOW].out_hold_until[SOURCE] = hold_until;
        inject_at = predicted + request_aim - trigger_delay;

        fork
          begin
            bit [31:0] quiet_status;
            longint read_start;
            longint read_end;
            quiet_low = active_high;
            do begin
              sample_status(PEER, quiet_status, read_start, read_end);
              if (quiet_status[RSF_STATUS_QUIET]) quiet_low = read_start;
            end while (quiet_status[RSF_STATUS_QUIET] && tb_top.h.cycle - active_high < UP_LIMIT);
            quiet_high = read_end;
            watch.dst_live = quiet_low;
          end
          begin
            bit [31:0] source_status;
            longint read_start;
            longint read_end;
            while (tb_top.h.cycle < hold_until - 64) tb_top.h.wait_cycles(1);
            gain_low = tb_top.h.cycle;
            do begin
              sample_status(SOURCE, source_status, read_start, read_end);
              if (!source_status[RSF_STATUS_PLANE_ACT_LO+SLOW]) gain_low = read_start;
            end while (!source_status[RSF_STATUS_PLANE_ACT_LO+SLOW] &&
                       tb_top.h.cycle - hold_until < UP_LIMIT);
            gain_high = read_end;
          end
          begin
            while (tb_top.h.cycle < inject_at) tb_top.h.wait_cycles(1);
            if (!tb_top.h.drv[SOURCE].idle())
              tb_top.h.sb.error($sformatf("round %0d: host of ep%0d still busy when the request was due",
                                          round, SOURCE));
            inject_at = tb_top.h.cycle;
            void'(tb_top.h.drv[SOURCE].send(PEER, TRIGGER_CLASS, RSF_MIN_PKT_BYTES));
            while (request_at < 0 && tb_top.h.cycle - inject_at < 1_000) begin
              tb_top.h.wait_cycles(1);
              foreach (watch.send_start[i])
              if (request_at < 0 && watch.send_start[i] > inject_at) request_at = watch.send_start[i];
            end
            load_on = 1;
          end
          if (forced) begin
            longint withheld_at;
            while (tb_top.h.cycle < hold_until) tb_top.h.wait_cycles(1);
            withhold_fast(1);
            withheld_at = tb_top.h.cycle;
            while (!reached_joined(hold_until) && tb_top.h.cycle - withheld_at < 4 * SLOW_MAX + 1_000)
              tb_top.h.wait_cycles(1);
            withhold_fast(0);
          end
        join
      end
    join

    // Both bounds come from reads a few cycles long, so the middles are good to a few cycles
    quiet_adjust += (quiet_low + quiet_high) / 2 - predicted;
    if (gain_high > hold_until) release_delay = (gain_low + gain_high) / 2 - hold_until;
    if (request_at > inject_at) trigger_delay = request_at - inject_at;

    // The join runs its course under load
    join_wait = tb_top.h.cycle;
    do begin
      tb_top.h.wait_cycles(64);
      tb_top.h.read_reg(PEER, RSF_REG_STATUS, status);
    end while (status[RSF_STATUS_PLANE_ACT_HI:RSF_STATUS_PLANE_ACT_LO] != ALL_PLANES &&
               tb_top.h.cycle - join_wait < UP_LIMIT);
    tb_top.h.wait_cycles(JOIN_RUN);
    tb_top.h.read_losses(PEER, window, group);
    watch.log_echoes = 0;
    watch.log_sends = 0;
    foreach (tb_top.h.plane[SLOW].in_log[SOURCE][i])
    if (first_cell < 0 && rsf_decode_hdr(tb_top.h.plane[SLOW].in_log[SOURCE][i].hdr).kind == RSF_KIND_CREDIT)
      first_cell = tb_top.h.plane[SLOW].in_log_start[SOURCE][i];
    tb_top.h.plane[SLOW].log_in[SOURCE] = 0;
    tb_top.h.plane[SLOW].in_log[SOURCE].delete();
    tb_top.h.plane[SLOW].in_log_start[SOURCE].delete();

    // The peer's first normal control cell, and the source's first one the peer could accept
    foreach (watch.echo_end[i]) begin
      if (watch.echo_start[i] <= release_cycle) continue;
      if (watch.echo_restart[i]) begin
        if (watch.echo_value[i] == watch.join_epoch && watch.echo_end[i] > gain_high) late_announces++;
      end else if (first_normal < 0) first_normal = i;
    end
    foreach (watch.reach_end[i]) if (first_reach < 0 && watch.reach_end[i] >= watch.dst_live) first_reach = i;

    // The race: the peer's first echo is its reset value, it matches the epoch the source took on
    // when the plane came back, and it reaches the source before any true echo does
    collision = first_normal >= 0 && watch.echo_value[first_normal] == watch.join_epoch &&
        !peer_had(watch.join_epoch, watch.echo_start[first_normal]) &&
        watch.echo_end[first_normal] > gain_high &&
        (watch.echo_at < 0 || watch.echo_end[first_normal] < watch.echo_at);
    full_race = collision && first_reach >= 0 && !watch.reach_joined[first_reach];
    if (collision) collisions++;
    if (full_race) full_races++;
    if (late_announces != 0) announce_collisions++;

    $display("round %0d%s: aims %0d and %0d, %0d returns to epoch %0d, quiet end of ep%0d in (%0d, %0d] (predicted %0d), request packet at %0d, request of ep%0d sent at %0d, plane %0d up at ep%0d in (%0d, %0d]; request and gain about %0d and %0d after the quiet end",
             round, forced ? " (forced)" : "", request_aim, gain_aim, toggles, LAST_EPOCH, PEER,
             quiet_low, quiet_high, predicted, inject_at, SOURCE, request_at, SLOW, SOURCE, gain_low,
             gain_high, request_at - (quiet_low + quiet_high) / 2,
             (gain_low + gain_high - quiet_low - quiet_high) / 2);
    if (first_normal >= 0)
      $display("round %0d: first normal control cell of ep%0d sent at %0d, at ep%0d at %0d, echo %0d valid %0d, %s; join epoch %0d",
               round, PEER, watch.echo_start[first_normal], SOURCE, watch.echo_end[first_normal],
               watch.echo_value[first_normal], watch.echo_valid[first_normal],
               peer_had(-1, watch.echo_start[first_normal]) ?
                   "after a cell of the source could be accepted" : "before any cell of the source was accepted",
               watch.join_epoch);
    if (first_reach >= 0)
      $display("round %0d: first control cell of ep%0d at ep%0d after the quiet period at %0d, epoch %0d, plane %0d %s tx_mask",
               round, SOURCE, PEER, watch.reach_end[first_reach], watch.reach_epoch[first_reach], SLOW,
               watch.reach_joined[first_reach] ? "in" : "not in");
    $display("round %0d: true echo at ep%0d at %0d, first credit cell on plane %0d at %0d%s, %0d late announcements matching, collision %0d, full race %0d; ep%0d since its enable ROB_WINDOW %0d, RSM_GAP/NO_SOP/LENGTH %0d",
             round, SOURCE, watch.echo_at, SLOW, first_cell,
             watch.early_joins != early_before ? " (early)" : "", late_announces, collision, full_race,
             PEER, window, group);

    if (watch.joins != joins_before + 1)
      tb_top.h.sb.error($sformatf("round %0d: plane %0d joined the tx_mask of ep%0d %0d times",
                                  round, SLOW, SOURCE, watch.joins - joins_before));
    if (first_cell < 0)
      tb_top.h.sb.error($sformatf("round %0d: plane %0d carried no credit cell of ep%0d after it came back",
                                  round, SLOW, SOURCE));
  endtask

  initial if (tb_top.h.selected("top_echo_before_accept")) begin
    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 600_000;
    tb_top.h.cfg.num_ep = 2;
    tb_top.h.set_plane_latency(SLOW, SLOW_MIN, SLOW_MAX, FAST_MIN, FAST_MAX);
    tb_top.h.bring_up();
    watch = new(SOURCE, PEER, SLOW, tb_top.h.sb);
    watch.echo_valid_bit = ECHO_VALID_BIT;
    for (int p = 0; p < TB_NUM_PLANES; p++) tb_top.h.plane[p].watch = watch;
    load_on = 1;
    tb_top.h.wait_cycles(WARM_CYCLES);

    // Every second round drops the source's new tx_mask on the fast planes, so the peer learns it
    // only from the slow plane and an early cell there would be skipped
    for (int round = 0; round < NUM_ROUNDS; round++)
      race_round(round, REQUEST_AIMS[round], GAIN_AIMS[round], round % 2 == 1);
    $display("race hit in %0d of %0d rounds (%0d with the peer's view of tx_mask still without plane %0d), %0d rounds with a matching announcement after the gain; %0d joins, %0d echoed, %0d with a credit cell before the echo, %0d false and %0d unmarked echoes",
             collisions, NUM_ROUNDS, full_races, SLOW, announce_collisions, watch.joins,
             watch.echoed_joins, watch.early_joins, watch.false_echoes, watch.unmarked_echoes);
    if (collisions == 0)
      tb_top.h.sb.error("the race was never hit, so the rounds show nothing about the echo");

    load_on = 0;
    tb_top.h.wait_quiescent(200_000, 2 * tb_top.h.cfg.refresh + 512);
    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_echo_before_accept");
  end
endmodule
