// One endpoint's link to a plane dies under load, and every peer must still hear from it once per REFRESH

module tb_top_link_dead_refresh;
  import rsf_tb_pkg::*;

  localparam int SOURCE = 0;
  localparam int REFRESH_MIN = 320;
  localparam int REFRESH_MAX = 500;
  localparam int LOAD_MIN = 3000;
  localparam int LOAD_MAX = 5000;
  localparam int DEPTH = 12;
  localparam int POLL = 16;
  localparam int NUM_PHASES = 2;
  localparam int KA_TIMEOUTS[NUM_PHASES] = '{1024, 2560};
  localparam int DOWN_HOLD = 2048;
  localparam int RESUME_CYCLES = 4000;
  localparam int DRAIN_LIMIT = 60_000;

  // The owed cells of up to fifteen other peers and the offer in hand can go ahead of a peer's
  // refresh, at up to 32 cycles each, so we allow the same 512 cycles as the crd refresh checker
  localparam int REFRESH_MARGIN = 512;

  // A peer ticks every REFRESH - 63 cycles and counts us lost after six ticks without a control cell
  localparam int LOSS_TICKS = 6;
  localparam int TICK_SHORTFALL = 63;

  // Decoders for SOURCE's four transmit links (channel q) and every endpoint's receive links
  // (channel 4 * (e + 1) + q). They run from reset, because cells follow back to back.
  localparam int CHANNELS = TB_NUM_PLANES * (TB_NUM_EP + 1);
  int beat[CHANNELS];
  bit [63:0] hdr[CHANNELS];
  bit close[CHANNELS];
  longint first_beat[CHANNELS];

  bit active;
  int refresh;
  int bound;
  int loss_silence;

  // Link death and plane down of each phase, and the dead plane while its link is out
  int phase = -1;
  int dead_plane = -1;
  longint kill_time[NUM_PHASES];
  longint down_time[NUM_PHASES];

  // Control cells from SOURCE to each peer, at the plane input and at the peer's receive port
  longint last_sent[TB_NUM_EP];
  bit flagged[TB_NUM_EP];
  longint longest_sent[TB_NUM_EP];
  longint longest_sent_end[TB_NUM_EP];
  longint longest_dead[NUM_PHASES][TB_NUM_EP];
  longint longest_dead_end[NUM_PHASES][TB_NUM_EP];
  longint longest_live[TB_NUM_EP];
  longint last_heard[TB_NUM_EP];
  longint longest_heard[TB_NUM_EP];
  longint longest_heard_end[TB_NUM_EP];
  longint control_count[TB_NUM_EP];

  // Credit cells on the revived plane, both ways
  bit counting_back;
  longint data_out_back;
  longint data_in_back;

  initial
    for (int e = 0; e < TB_NUM_EP; e++) begin
      last_sent[e]  = -1;
      last_heard[e] = -1;
      for (int ph = 0; ph < NUM_PHASES; ph++) longest_dead_end[ph][e] = -1;
    end

  // True in the cycle of a cell's last beat
  function automatic bit take_word(int ch, bit valid, bit [31:0] word, longint now);
    if (!valid) begin
      beat[ch] = 0;
      return 0;
    end
    if (beat[ch] == 0) first_beat[ch] = now;
    if (beat[ch] < RSF_HDR_BEATS) hdr[ch][32*(1-beat[ch])+:32] = word;
    if (beat[ch] == RSF_HDR_BEATS + RSF_CTL_CLOSE / 32) close[ch] = word[RSF_CTL_CLOSE%32];
    beat[ch] = beat[ch] + 1 == RSF_CELL_BEATS ? 0 : beat[ch] + 1;
    return beat[ch] == 0;
  endfunction

  function automatic string dead_note();
    if (phase < 0 || dead_plane < 0) return "";
    return $sformatf(", link to plane %0d dead since cycle %0d (KA_TIMEOUT %0d)", dead_plane,
                     kill_time[phase], KA_TIMEOUTS[phase]);
  endfunction

  // A gap falls in a phase's dead stretch when it ends after the link died and began before the
  // plane went down at SOURCE
  function automatic void control_sent(int peer, longint start);
    if (last_sent[peer] >= 0) begin
      longint gap = start - last_sent[peer];
      bit live = 1;
      if (gap > longest_sent[peer]) begin
        longest_sent[peer] = gap;
        longest_sent_end[peer] = start;
      end
      for (int ph = 0; ph < NUM_PHASES; ph++)
      if (ph <= phase && start > kill_time[ph] &&
          (down_time[ph] < 0 || last_sent[peer] < down_time[ph])) begin
        live = 0;
        if (gap > longest_dead[ph][peer]) begin
          longest_dead[ph][peer] = gap;
          longest_dead_end[ph][peer] = start;
        end
      end
      if (live && gap > longest_live[peer]) longest_live[peer] = gap;
      if (gap > bound)
        $display("control gap ep%0d to ep%0d closed: %0d cycles, from cycle %0d to %0d%s", SOURCE,
                 peer, gap, last_sent[peer], start, dead_note());
    end
    last_sent[peer] = start;
    flagged[peer] = 0;
    control_count[peer]++;
  endfunction

  function automatic void control_heard(int peer, longint now);
    if (last_heard[peer] >= 0 && now - last_heard[peer] > longest_heard[peer]) begin
      longest_heard[peer] = now - last_heard[peer];
      longest_heard_end[peer] = now;
    end
    last_heard[peer] = now;
  endfunction

  // A cell that ends while its plane drops SOURCE's input never entered the plane
  function automatic void sent(int q);
    rsf_hdr_t h = rsf_decode_hdr(hdr[q]);
    if (!tb_top.h.plane[q].link_ok(SOURCE)) return;
    if (h.kind == RSF_KIND_CREDIT && counting_back && q == dead_plane) data_out_back++;
    if (h.kind != RSF_KIND_CTRL || close[q] || h.dst == SOURCE || h.dst >= TB_NUM_EP) return;
    control_sent(h.dst, first_beat[q]);
  endfunction

  function automatic void received(int e, int q, longint now);
    int ch = TB_NUM_PLANES * (e + 1) + q;
    rsf_hdr_t h = rsf_decode_hdr(hdr[ch]);
    if (e == SOURCE) begin
      if (h.kind == RSF_KIND_CREDIT && counting_back && q == dead_plane) data_in_back++;
      return;
    end
    if (h.kind == RSF_KIND_CTRL && h.src == SOURCE && h.dst == e && !close[ch]) control_heard(e, now);
  endfunction

  // Flagged once per gap, as soon as it passes the bound
  function automatic void watch_open_gap(int peer, longint now);
    if (last_sent[peer] < 0 || flagged[peer] || now - last_sent[peer] <= bound) return;
    flagged[peer] = 1;
    tb_top.h.sb.error($sformatf(
                      "no control cell from ep%0d to ep%0d entered a plane for %0d cycles after cycle %0d, REFRESH %0d allows %0d%s",
                      SOURCE, peer, now - last_sent[peer], last_sent[peer], refresh, bound,
                      dead_note()));
  endfunction

  always @(posedge tb_top.h.clk) begin
    longint now;
    now = tb_top.h.cycle;
    for (int q = 0; q < TB_NUM_PLANES; q++) begin
      if (take_word(q, tb_top.h.pl_tx_valid[SOURCE][q] === 1'b1,
                    tb_top.h.pl_tx_data[SOURCE][RSF_LINK_W*q+:RSF_LINK_W], now) && active)
        sent(q);
      for (int e = 0; e < TB_NUM_EP; e++)
      if (take_word(TB_NUM_PLANES * (e + 1) + q, tb_top.h.pl_rx_valid[e][q] === 1'b1,
                    tb_top.h.pl_rx_data[e][RSF_LINK_W*q+:RSF_LINK_W], now) && active)
        received(e, q, now);
    end
    if (active) for (int e = 0; e < TB_NUM_EP; e++) if (e != SOURCE) watch_open_gap(e, now);
  end

  task automatic read_flush(int ep, output int value);
    bit [31:0] word;
    tb_top.h.read_reg(ep, RSF_REG_DROP_BASE + 16'(4 * RSF_DROP_ING_FLUSH), word);
    value = word;
  endtask

  // A peer that counted SOURCE lost flushes the credit packets it holds for it
  task automatic check_no_loss(string when, int flush_base[TB_NUM_EP]);
    for (int e = 0; e < TB_NUM_EP; e++) begin
      int value;
      if (e == SOURCE) continue;
      read_flush(e, value);
      $display("%s: ING_FLUSH of ep%0d grew by %0d", when, e, value - flush_base[e]);
      if (value != flush_base[e])
        tb_top.h.sb.error($sformatf("%s: ING_FLUSH of ep%0d grew by %0d, so it counted ep%0d lost",
                                    when, e, value - flush_base[e], SOURCE));
    end
  endtask

  function automatic void print_gaps(int last_phase);
    for (int e = 0; e < TB_NUM_EP; e++) begin
      string dead = "";
      if (e == SOURCE) continue;
      for (int ph = 0; ph <= last_phase; ph++)
      dead = {dead, $sformatf(", %0d with KA_TIMEOUT %0d (ending at cycle %0d)",
                              longest_dead[ph][e], KA_TIMEOUTS[ph], longest_dead_end[ph][e])};
      $display("GAP ep%0d to ep%0d: longest %0d cycles at the plane input (ending at cycle %0d), %0d outside the dead stretches, between link death and plane down%s, longest %0d at the receive port, %0d control cells, bound %0d",
               SOURCE, e, longest_sent[e], longest_sent_end[e], longest_live[e], dead,
               longest_heard[e], control_count[e], bound);
    end
  endfunction

  task automatic run_phase(int ph, longint traffic_start, int flush_base[TB_NUM_EP],
                           output longint resumed);
    int p = $urandom_range(TB_NUM_PLANES - 1);
    longint kill_at = traffic_start + $urandom_range(LOAD_MAX, LOAD_MIN);
    longint up;
    longint out_before;
    longint in_before;

    if (KA_TIMEOUTS[ph] != RSF_DEF_KA_TIMEOUT)
      tb_top.h.write_reg(SOURCE, RSF_REG_KA_TIMEOUT, KA_TIMEOUTS[ph]);
    while (tb_top.h.cycle < kill_at) tb_top.h.wait_cycles(1);

    // Both directions of the link die: no cell taken, no credit returned, nothing delivered
    down_time[ph] = -1;
    kill_time[ph] = tb_top.h.cycle;
    dead_plane = p;
    phase = ph;
    tb_top.h.plane[p].kill_link(SOURCE, 0);
    $display("phase %0d: link between ep%0d and plane %0d dead at cycle %0d, %0d cycles into the traffic, KA_TIMEOUT %0d",
             ph, SOURCE, p, kill_time[ph], kill_time[ph] - traffic_start, KA_TIMEOUTS[ph]);

    tb_top.h.wait_plane_up(SOURCE, p, 0, 2 * KA_TIMEOUTS[ph] + 1024, POLL, down_time[ph]);
    if (down_time[ph] < 0) begin
      tb_top.h.sb.error($sformatf("phase %0d: plane %0d still up at ep%0d %0d cycles after its link died",
                                  ph, p, SOURCE, tb_top.h.cycle - kill_time[ph]));
      down_time[ph] = tb_top.h.cycle;
    end
    $display("phase %0d: plane %0d down at ep%0d by cycle %0d, %0d cycles after the link died", ph,
             p, SOURCE, down_time[ph], down_time[ph] - kill_time[ph]);

    // Peers learn the new receive mask within a refresh period, and the link comes back after
    // that. Credit cells a peer still sends on the plane before it is up again may be lost.
    tb_top.h.wait_cycles(DOWN_HOLD);
    tb_top.h.plane[p].revive_link(SOURCE);
    tb_top.h.plane[p].held_down[SOURCE] = 1;
    $display("phase %0d: link between ep%0d and plane %0d back at cycle %0d", ph, SOURCE, p,
             tb_top.h.cycle);
    tb_top.h.wait_plane_up(SOURCE, p, 1, 8 * KA_TIMEOUTS[ph] + 4096, POLL, up);
    tb_top.h.plane[p].held_down[SOURCE] = 0;
    if (up < 0) begin
      tb_top.h.sb.error($sformatf("phase %0d: plane %0d never came back at ep%0d", ph, p, SOURCE));
      up = tb_top.h.cycle;
    end
    $display("phase %0d: plane %0d up at ep%0d by cycle %0d", ph, p, SOURCE, up);

    // Credit cells use the plane again both ways
    out_before = data_out_back;
    in_before = data_in_back;
    counting_back = 1;
    tb_top.h.wait_cycles(RESUME_CYCLES);
    counting_back = 0;
    $display("phase %0d: %0d credit cells from ep%0d and %0d toward it on plane %0d in %0d cycles after it came back",
             ph, data_out_back - out_before, SOURCE, data_in_back - in_before, p, RESUME_CYCLES);
    if (data_out_back == out_before || data_in_back == in_before)
      tb_top.h.sb.error($sformatf(
                        "phase %0d: traffic did not resume on plane %0d at ep%0d (%0d cells out, %0d in)",
                        ph, p, SOURCE, data_out_back - out_before, data_in_back - in_before));
    dead_plane = -1;
    check_no_loss($sformatf("phase %0d", ph), flush_base);
    print_gaps(ph);
    resumed = up;
  endtask

  initial if (tb_top.h.selected("top_link_dead_refresh")) begin
    int flush_base[TB_NUM_EP];
    longint traffic_start;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 300_000;
    tb_top.h.bring_up();

    // Every endpoint takes the same REFRESH, because a peer judges our silence by its own tick
    refresh = $urandom_range(REFRESH_MAX, REFRESH_MIN);
    bound = refresh + REFRESH_MARGIN;
    loss_silence = LOSS_TICKS * (refresh - TICK_SHORTFALL);
    tb_top.h.cfg.refresh = refresh;
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.write_reg(e, RSF_REG_REFRESH, refresh);
    for (int e = 0; e < TB_NUM_EP; e++) read_flush(e, flush_base[e]);
    $display("REFRESH %0d on every endpoint, control gap bound %0d, six refresh ticks %0d", refresh,
             bound, loss_silence);

    fork
      tb_top.h.keep_loaded(16'hF, DEPTH, 4'hF);
    join_none
    traffic_start = tb_top.h.cycle;

    // Gaps that began under the reset value of REFRESH are not judged
    tb_top.h.wait_cycles(2 * REFRESH_MAX);
    active = 1;

    for (int ph = 0; ph < NUM_PHASES; ph++) run_phase(ph, traffic_start, flush_base, traffic_start);

    tb_top.h.load_on = 0;
    tb_top.h.wait_quiescent(DRAIN_LIMIT, 2 * refresh + 512);
    active = 0;
    print_gaps(NUM_PHASES - 1);
    for (int e = 0; e < TB_NUM_EP; e++)
    if (e != SOURCE && longest_heard[e] >= loss_silence)
      tb_top.h.sb.error($sformatf(
                        "ep%0d heard no control cell from ep%0d for %0d cycles up to cycle %0d, six refresh ticks are %0d",
                        e, SOURCE, longest_heard[e], longest_heard_end[e], loss_silence));
    check_no_loss("end", flush_base);
    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_link_dead_refresh");
  end
endmodule
