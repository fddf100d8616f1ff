// Scheduled traffic one way on plane 2 fills seven slots in eight, and the sender's keepalives keep the plane up

module tb_top_plane_oneway_sched_keepalive;
  import rsf_tb_pkg::*;

  localparam int PLANE = 2;
  localparam int SENDER = 0;
  localparam int PARTNER = 1;
  localparam int CREDIT_DEST = 3;
  localparam int TRAFFIC_CYCLES = 60_000;
  localparam int BACKLOG_CELLS = 40;
  localparam int MIN_CELLS = 1_000;

  // A slot is chosen in the cycle before it starts, and beat 0 goes out four cycles after the start.
  // The margin covers where the design counts the silence and the last keepalive from. The silence
  // is judged at the margin before the choice, but the keepalive is taken as of the cell start,
  // because a keepalive that went in a slot after that point has already served the due one.
  localparam int CHOICE_LEAD = 5;
  localparam int MARGIN = 40;
  localparam int HISTORY = 64;

  bit watching;
  int ka_period;
  int ka_timeout;
  int tx_beat[TB_NUM_EP];
  longint last_rx[TB_NUM_EP];
  longint last_ka[TB_NUM_EP];
  longint rx_history[TB_NUM_EP][HISTORY];
  longint longest_silence[TB_NUM_EP];
  longint keepalives[TB_NUM_EP];
  int overtaken[TB_NUM_EP];

  // Plane pins of every endpoint, seen at the same edges as the plane model
  always @(posedge tb_top.h.clk)
    if (watching)
      for (int e = 0; e < TB_NUM_EP; e++) begin
        automatic longint now = tb_top.h.cycle;
        if (tb_top.h.pl_rx_valid[e][PLANE]) last_rx[e] = now;
        if (now - last_rx[e] > longest_silence[e]) longest_silence[e] = now - last_rx[e];
        if (tb_top.h.pl_tx_valid[e][PLANE]) begin
          if (tx_beat[e] == 0) cell_start(e, tb_top.h.pl_tx_data[e][32*PLANE+20+:2], now);
          tx_beat[e] = (tx_beat[e] + 1) % RSF_CELL_BEATS;
        end
        rx_history[e][now%HISTORY] = last_rx[e];
      end

  // Beat 0 carries header bits 63:32, so the kind is in its bits 21:20
  function automatic void cell_start(int ep, bit [1:0] kind, longint now);
    longint choice = now - CHOICE_LEAD - MARGIN;
    bit quiet;
    bit due;
    if (kind == RSF_KIND_KEEPALIVE) begin
      last_ka[ep] = now;
      keepalives[ep]++;
      return;
    end
    if (kind == RSF_KIND_SCHED) return;
    quiet = choice - rx_history[ep][choice%HISTORY] >= ka_period + MARGIN;
    due = choice - last_ka[ep] >= ka_period + MARGIN;
    if (!quiet || !due) return;
    overtaken[ep]++;
    if (overtaken[ep] <= 3)
      tb_top.h.sb.error($sformatf(
                        "ep%0d: kind %0d cell on plane %0d in cycle %0d while its receiver had been quiet since %0d and its last keepalive left in %0d",
                        ep, kind, PLANE, now, rx_history[ep][choice%HISTORY], last_ka[ep]));
  endfunction

  // Keeps about BACKLOG_CELLS scheduled cells ahead of the calendar, below the VOQ cap, and credit
  // packets to another endpoint behind them. Nothing but control cells is sent toward the sender.
  task automatic feed(int src, longint stop);
    int queued = 0;
    int seen = 0;
    int scan = 0;
    while (tb_top.h.cycle < stop) begin
      while (scan < tb_top.h.model.sched_list.size()) begin
        if (tb_top.h.model.sched_list[scan].src == src) seen++;
        scan++;
      end
      if (queued - seen < BACKLOG_CELLS) begin
        automatic int len = tb_top.env.sched_length(3);
        void'(tb_top.h.drv[src].send(PARTNER, tb_top.env.SCHED_CLASS, len));
        queued += (len + RSF_CELL_BYTES - 1) / RSF_CELL_BYTES;
      end
      if (tb_top.h.drv[src].queue.size() < 3)
        void'(tb_top.h.drv[src].send(CREDIT_DEST, $urandom_range(tb_top.env.BE_CLASS),
                                     $urandom_range(1500, RSF_MIN_PKT_BYTES)));
      tb_top.h.wait_cycles(1);
    end
  endtask

  initial if (tb_top.h.selected("top_plane_oneway_sched_keepalive")) begin
    longint stop;
    bit [31:0] value;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 400_000;
    ka_period = RSF_DEF_KA_PERIOD;
    ka_timeout = tb_top.h.cfg.ka_timeout;

    // Seven slots in every eight of plane 2 to the partner, the most a calendar may hold. With the
    // partner's own keepalives its plane 2 output runs at about 96%, so the planes get no jitter: an
    // output that waits for a late cell at its head would fall behind for good.
    tb_top.env.delay = 1024;
    tb_top.env.skew_planes(0);
    for (int s = 0; s < RSF_SLOTS; s++)
    if (s % 8 != 0) tb_top.env.wanted[SENDER].entry[PLANE][s] = tb_top.env.entry(PARTNER, tb_top.env.SCHED_CLASS);
    tb_top.env.setup();
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.write_reg(e, RSF_REG_INT_STATUS, '1);

    for (int e = 0; e < TB_NUM_EP; e++) begin
      last_rx[e] = tb_top.h.cycle;
      last_ka[e] = tb_top.h.cycle;
      for (int i = 0; i < HISTORY; i++) rx_history[e][i] = tb_top.h.cycle;
    end
    watching = 1;
    stop = tb_top.h.cycle + TRAFFIC_CYCLES;
    feed(SENDER, stop);
    tb_top.env.drain();
    watching = 0;

    for (int e = 0; e < TB_NUM_EP; e++) begin
      $display("ep%0d: plane %0d receiver silent for at most %0d cycles, %0d keepalives sent", e,
               PLANE, longest_silence[e], keepalives[e]);
      if (longest_silence[e] >= ka_timeout)
        tb_top.h.sb.error($sformatf("ep%0d: plane %0d receiver silent for %0d cycles, KA_TIMEOUT %0d",
                                    e, PLANE, longest_silence[e], ka_timeout));
      tb_top.h.read_reg(e, RSF_REG_INT_STATUS, value);
      if (value[RSF_INT_PLANE_DOWN])
        tb_top.h.sb.error($sformatf("ep%0d: INT_STATUS %08x, a plane went down", e, value));
      tb_top.h.read_reg(e, RSF_REG_STATUS, value);
      if (value[RSF_STATUS_PLANE_UP_HI:RSF_STATUS_PLANE_UP_LO] != 4'hF)
        tb_top.h.sb.error($sformatf("ep%0d: STATUS %08x, a plane is down", e, value));
    end
    $display("ep%0d: %0d credit or control cells on plane %0d while a keepalive was due on a quiet receiver",
             SENDER, overtaken[SENDER], PLANE);
    if (keepalives[SENDER] == 0)
      tb_top.h.sb.error($sformatf("ep%0d sent no keepalive on plane %0d", SENDER, PLANE));
    tb_top.env.close("top_plane_oneway_sched_keepalive", 1, MIN_CELLS);
  end
endmodule
