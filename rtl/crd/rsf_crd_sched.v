// Egress grant scheduler.
// Two round-robin arbiters over the windows with demand pick one window per
// cycle, guaranteed-credit windows first, and the pick is registered. In the
// next cycle we read that window, refresh its freed point from rob, add the
// class quantum to its deficit and make at most one grant: a completion grant
// up to pkt_end, or extra 4-cell units bounded by the deficit, the window,
// the completion reserve and the token bucket. The window is written back in
// the same cycle, so the pick register is the only pipeline stage.
module rsf_crd_sched (
    clk,
    rst_n,
    lat,
    tv_req,
    active,
    csr_class_mode,
    csr_quantum,
    csr_drain_rate,
    csr_sched_part,
    csr_refresh,
    win_ready,
    win_active,
    win_limit,
    win_qend,
    win_end,
    win_freed,
    win_sent_limit,
    win_deficit,
    rob_win_freed,
    reserved,
    sync_apply,
    sync_win,
    restart_valid,
    restart_peer,
    sch_we,
    sch_win,
    sch_limit,
    sch_freed,
    sch_deficit,
    sch_hint,
    sch_wait,
    sch_add,
    sch_release,
    sch_trigger,
    reclaim_mask,
    sch_parity_err,
    sch_tvec_err
);

  // The shared include files hold constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  `include "rsf_cell.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DeficitW = 10;
  localparam integer ReserveW = 10;

  input wire clk;
  input wire rst_n;
  input wire lat;
  input wire tv_req;
  input wire active;
  input wire [RSF_NUM_CLASSES*RSF_MODE_W-1:0] csr_class_mode;
  input wire [RSF_NUM_CLASSES*RSF_QUANTUM_W-1:0] csr_quantum;
  input wire [RSF_TMO_W-1:0] csr_drain_rate;
  input wire [RSF_PART_W-1:0] csr_sched_part;
  input wire [RSF_TMO_W-1:0] csr_refresh;
  input wire [RSF_NUM_WIN-1:0] win_ready;
  input wire [RSF_NUM_WIN-1:0] win_active;
  input wire [RSF_NUM_WIN*RSF_SEQ_W-1:0] win_limit;
  input wire [RSF_NUM_WIN*RSF_SEQ_W-1:0] win_qend;
  input wire [RSF_NUM_WIN*RSF_SEQ_W-1:0] win_end;
  input wire [RSF_NUM_WIN*RSF_SEQ_W-1:0] win_freed;
  input wire [RSF_NUM_WIN*RSF_SEQ_W-1:0] win_sent_limit;
  input wire [RSF_NUM_WIN*DeficitW-1:0] win_deficit;
  input wire [RSF_NUM_WIN*RSF_SEQ_W-1:0] rob_win_freed;
  input wire [ReserveW-1:0] reserved;
  input wire sync_apply;
  input wire [RSF_WIN_W-1:0] sync_win;
  input wire restart_valid;
  input wire [RSF_EP_W-1:0] restart_peer;
  output wire sch_we;
  output wire [RSF_WIN_W-1:0] sch_win;
  output wire [RSF_SEQ_W-1:0] sch_limit;
  output wire [RSF_SEQ_W-1:0] sch_freed;
  output reg [DeficitW-1:0] sch_deficit;
  output wire sch_hint;
  output wire sch_wait;
  output wire [ReserveW-1:0] sch_add;
  output wire [ReserveW-1:0] sch_release;
  output wire [RSF_NUM_EP-1:0] sch_trigger;
  output wire [RSF_NUM_WIN-1:0] reclaim_mask;
  output wire sch_parity_err;
  output wire sch_tvec_err;


  localparam integer GrantW = 7;
  localparam integer TokenFracW = 10;
  localparam integer TokenIntW = 8;
  localparam integer TokenW = TokenFracW + TokenIntW;
  localparam integer TokenCap = 64;
  localparam [RSF_SEQ_W-1:0] LimitMoveMin = 8;
  localparam [GrantW-1:0] Window = RSF_WINDOW[GrantW-1:0];
  localparam [GrantW-1:0] UnitRound = RSF_GRANT_UNIT[GrantW-1:0] - 1'b1;
  localparam [GrantW-1:0] UnitMask = ~UnitRound;
  localparam [ReserveW-1:0] CreditCells = RSF_ROB_CELLS[ReserveW-1:0];
  localparam [ReserveW-1:0] Reserve = RSF_COMPL_RESERVE[ReserveW-1:0];
  localparam [ReserveW-1:0] ReserveUnit = Reserve + RSF_GRANT_UNIT[ReserveW-1:0];
  localparam signed [DeficitW-1:0] DeficitMax = {1'b0, {(DeficitW - 1) {1'b1}}};
  localparam signed [DeficitW:0] DeficitMaxWide = {2'b00, {(DeficitW - 1) {1'b1}}};
  localparam [TokenW:0] TokenFull = {TokenCap[TokenIntW:0], {TokenFracW{1'b0}}};

  // Pick stage
  wire        [  RSF_NUM_WIN-1:0] gc_mask;
  wire        [    RSF_WIN_W-1:0] gc_idx;
  wire        [    RSF_WIN_W-1:0] be_idx;
  wire                            gc_any;
  wire                            be_any;
  wire                            gc_err;
  wire                            be_err;
  wire        [      RSF_WIN_W:0] pick_s1_q;
  wire        [      RSF_WIN_W:0] pick_s1_d;
  wire                            pick_err;
  wire                            pick_valid_s1;
  wire        [    RSF_WIN_W-1:0] win_s1;

  // Window read
  wire        [    RSF_SEQ_W-1:0] limit;
  wire        [    RSF_SEQ_W-1:0] qend;
  wire        [    RSF_SEQ_W-1:0] pkt_end;
  wire        [    RSF_SEQ_W-1:0] freed;
  wire        [    RSF_SEQ_W-1:0] rob_freed;
  wire        [    RSF_SEQ_W-1:0] sent_limit;
  wire signed [     DeficitW-1:0] deficit;
  wire        [RSF_QUANTUM_W-1:0] quantum;
  wire                            visit;

  // Checked differences
  wire        [    RSF_SEQ_W-1:0] gain;
  wire                            gain_behind;
  wire        [    RSF_SEQ_W-1:0] held;
  wire        [    RSF_SEQ_W-1:0] end_gap;
  wire                            end_behind;
  wire                            end_equal;
  wire        [    RSF_SEQ_W-1:0] queue_gap;
  wire                            queue_behind;
  wire                            queue_equal;
  wire        [    RSF_SEQ_W-1:0] moved;
  wire                            moved_behind;
  wire        [              4:0] cmp_err;

  // Decision
  wire        [    RSF_SEQ_W-1:0] freed_step;
  wire        [    RSF_SEQ_W-1:0] window_held;
  wire        [     ReserveW-1:0] reserved_now;
  wire        [     ReserveW-1:0] space;
  wire        [       GrantW-1:0] window_room;
  wire        [     ReserveW-1:0] space_room;
  wire        [       GrantW-1:0] tokens;
  wire signed [       DeficitW:0] deficit_sum;
  wire signed [     DeficitW-1:0] deficit_visit;
  wire                            need_completion;
  wire                            need_extra;
  wire                            end_far;
  wire        [       GrantW-1:0] completion_cells;
  wire                            completion_ok;
  wire        [       GrantW-1:0] queue_cells;
  wire        [       GrantW-1:0] deficit_cells;
  wire        [       GrantW-1:0] window_cells;
  wire        [       GrantW-1:0] space_cells;
  wire        [       GrantW-1:0] token_cells;
  reg         [       GrantW-1:0] extra_cells;
  wire        [       GrantW-1:0] grant_cells;
  wire                            blocked_window;
  wire                            blocked_space;
  wire                            blocked_token;
  wire                            demand_left;
  wire signed [     DeficitW-1:0] deficit_after;

  // Idle credit reclaim
  wire                            starve_see;
  wire                            completion_made;
  wire                            starve_fire;
  wire                            starve_active;
  wire                            starve_gc;
  wire        [    RSF_TMO_W-1:0] starve_timer;
  wire        [    RSF_TMO_W+1:0] starve_d;
  wire                            starve_err;

  // Token bucket
  wire        [       TokenW-1:0] token_q;
  wire        [       TokenW-1:0] token_d;
  wire        [         TokenW:0] token_sum;
  wire                            token_err;

  // Comparator outputs we do not need at this site
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [  RSF_NUM_WIN-1:0] unused_gc_grant;
  wire        [  RSF_NUM_WIN-1:0] unused_be_grant;
  wire                            unused_gain_cmp_equal;
  wire                            unused_gain_cmp_tv_done;
  wire                            unused_held_cmp_a_behind_b;
  wire                            unused_held_cmp_equal;
  wire                            unused_held_cmp_tv_done;
  wire                            unused_end_cmp_tv_done;
  wire                            unused_queue_cmp_tv_done;
  wire                            unused_moved_cmp_equal;
  wire                            unused_moved_cmp_tv_done;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar w;

  // guaranteed-credit windows first
  generate
    for (w = 0; w < RSF_NUM_WIN; w = w + 1) begin : g_mask
      assign gc_mask[w] = csr_class_mode[(w%RSF_NUM_CLASSES)*RSF_MODE_W+:RSF_MODE_W] == RSF_MODE_GC;
    end
  endgenerate

  rsf_rr_arb #(
      .N    (RSF_NUM_WIN),
      .IDX_W(RSF_WIN_W)
  ) u_gc_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .lat      (lat),
      .req      (win_ready & gc_mask),
      .advance  (active),
      .grant    (unused_gc_grant),
      .grant_idx(gc_idx),
      .any      (gc_any),
      .err      (gc_err)
  );

  rsf_rr_arb #(
      .N    (RSF_NUM_WIN),
      .IDX_W(RSF_WIN_W)
  ) u_be_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .lat      (lat),
      .req      (win_ready & ~gc_mask),
      .advance  (active && !gc_any),
      .grant    (unused_be_grant),
      .grant_idx(be_idx),
      .any      (be_any),
      .err      (be_err)
  );

  assign pick_s1_d = {active && (gc_any || be_any), gc_any ? gc_idx : be_idx};

  rsf_preg #(
      .WIDTH(RSF_WIN_W + 1)
  ) u_pick_s1 (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (pick_s1_d),
      .q    (pick_s1_q),
      .err  (pick_err)
  );

  assign pick_valid_s1 = pick_s1_q[RSF_WIN_W];
  assign win_s1 = pick_s1_q[RSF_WIN_W-1:0];

  // read the picked window
  assign limit = win_limit[win_s1*RSF_SEQ_W+:RSF_SEQ_W];
  assign qend = win_qend[win_s1*RSF_SEQ_W+:RSF_SEQ_W];
  assign pkt_end = win_end[win_s1*RSF_SEQ_W+:RSF_SEQ_W];
  assign freed = win_freed[win_s1*RSF_SEQ_W+:RSF_SEQ_W];
  assign rob_freed = rob_win_freed[win_s1*RSF_SEQ_W+:RSF_SEQ_W];
  assign sent_limit = win_sent_limit[win_s1*RSF_SEQ_W+:RSF_SEQ_W];
  assign deficit = win_deficit[win_s1*DeficitW+:DeficitW];
  assign quantum = csr_quantum[win_s1[RSF_CLASS_W-1:0]*RSF_QUANTUM_W+:RSF_QUANTUM_W];

  // A sync or a peer restart on the same window this cycle wins, and the visit is dropped.
  assign visit = pick_valid_s1 && win_active[win_s1] && !(sync_apply && (sync_win == win_s1)) &&
                 !(restart_valid && (restart_peer == win_s1[RSF_WIN_W-1:RSF_CLASS_W]));

  rsf_seqcmp_chk u_gain_cmp (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (lat),
      .use_valid (visit),
      .a         (rob_freed),
      .b         (freed),
      .diff      (gain),
      .a_behind_b(gain_behind),
      .equal     (unused_gain_cmp_equal),
      .tv_req    (tv_req),
      .err       (cmp_err[0]),
      .tv_done   (unused_gain_cmp_tv_done)
  );

  rsf_seqcmp_chk u_held_cmp (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (lat),
      .use_valid (visit),
      .a         (limit),
      .b         (freed),
      .diff      (held),
      .a_behind_b(unused_held_cmp_a_behind_b),
      .equal     (unused_held_cmp_equal),
      .tv_req    (tv_req),
      .err       (cmp_err[1]),
      .tv_done   (unused_held_cmp_tv_done)
  );

  rsf_seqcmp_chk u_end_cmp (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (lat),
      .use_valid (visit),
      .a         (pkt_end),
      .b         (limit),
      .diff      (end_gap),
      .a_behind_b(end_behind),
      .equal     (end_equal),
      .tv_req    (tv_req),
      .err       (cmp_err[2]),
      .tv_done   (unused_end_cmp_tv_done)
  );

  rsf_seqcmp_chk u_queue_cmp (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (lat),
      .use_valid (visit),
      .a         (qend),
      .b         (limit),
      .diff      (queue_gap),
      .a_behind_b(queue_behind),
      .equal     (queue_equal),
      .tv_req    (tv_req),
      .err       (cmp_err[3]),
      .tv_done   (unused_queue_cmp_tv_done)
  );

  // freed refresh, forward only and never past limit
  assign freed_step = gain_behind ? {RSF_SEQ_W{1'b0}} : (gain < held) ? gain : held;
  assign window_held = held - freed_step;
  assign reserved_now = reserved - freed_step[ReserveW-1:0];

  // room left in the window, the credit space and the bucket
  assign space = CreditCells - {{(ReserveW - RSF_PART_W) {1'b0}}, csr_sched_part};
  assign window_room = (window_held > {{(RSF_SEQ_W - GrantW) {1'b0}}, Window}) ? {GrantW{1'b0}} :
                       Window - window_held[GrantW-1:0];
  assign space_room = (space > reserved_now) ? space - reserved_now : {ReserveW{1'b0}};
  assign tokens = (token_q[TokenW-1:TokenFracW] > {1'b0, Window}) ? Window : token_q[TokenFracW+:GrantW];

  // DRR quantum for this visit
  assign deficit_sum = {deficit[DeficitW-1], deficit} + $signed(
      {{(DeficitW + 1 - RSF_QUANTUM_W) {1'b0}}, quantum}
  );
  assign deficit_visit = (deficit_sum > DeficitMaxWide) ? DeficitMax : deficit_sum[DeficitW-1:0];

  // completion grant, rounded up to whole units
  assign need_completion = !end_behind && !end_equal;
  assign need_extra = !queue_behind && !queue_equal;
  assign end_far = end_gap > {{(RSF_SEQ_W - GrantW) {1'b0}}, Window};
  assign completion_cells = (end_gap[GrantW-1:0] + UnitRound) & UnitMask;
  assign completion_ok = !end_far && (completion_cells <= window_room) &&
                         ({{(ReserveW - GrantW) {1'b0}}, completion_cells} <= space_room) &&
                         (completion_cells <= tokens) && (deficit_visit > 0);

  // extra units
  assign queue_cells = (queue_gap > {{(RSF_SEQ_W - GrantW) {1'b0}}, Window}) ? Window :
                       ((queue_gap[GrantW-1:0] + UnitRound) & UnitMask);
  assign deficit_cells = (deficit_visit <= 0) ? {GrantW{1'b0}} : (deficit_visit > $signed(
      {{(DeficitW - GrantW) {1'b0}}, Window}
  )) ? Window : (deficit_visit[GrantW-1:0] & UnitMask);
  assign window_cells = window_room & UnitMask;
  assign space_cells = (space_room < ReserveUnit) ? {GrantW{1'b0}} :
                       (space_room - Reserve > {{(ReserveW - GrantW) {1'b0}}, Window}) ? Window :
                       (space_room[GrantW-1:0] - Reserve[GrantW-1:0]) & UnitMask;
  assign token_cells = tokens & UnitMask;

  always @* begin
    extra_cells = queue_cells;
    if (deficit_cells < extra_cells) extra_cells = deficit_cells;
    if (window_cells < extra_cells) extra_cells = window_cells;
    if (space_cells < extra_cells) extra_cells = space_cells;
    if (token_cells < extra_cells) extra_cells = token_cells;
  end

  assign grant_cells = !visit ? {GrantW{1'b0}} :
                       need_completion ? (completion_ok ? completion_cells : {GrantW{1'b0}}) :
                       need_extra ? extra_cells : {GrantW{1'b0}};

  assign blocked_window = need_completion ? (end_far || (completion_cells > window_room)) :
                          (window_cells == {GrantW{1'b0}});
  assign blocked_space = need_completion ?
                         ({{(ReserveW - GrantW) {1'b0}}, completion_cells} > space_room) :
                         (space_cells == {GrantW{1'b0}});
  assign blocked_token = need_completion ? (completion_cells > tokens) :
                         (token_cells == {GrantW{1'b0}});
  assign demand_left = need_completion ?
      (!completion_ok || (need_extra && (queue_gap > {{(RSF_SEQ_W - GrantW) {1'b0}}, grant_cells}))) :
      (need_extra && (queue_gap > {{(RSF_SEQ_W - GrantW) {1'b0}}, grant_cells}));

  // deficit write-back
  assign deficit_after = deficit_visit - $signed({{(DeficitW - GrantW) {1'b0}}, grant_cells});

  always @* begin
    if (!need_completion && !need_extra) begin
      sch_deficit = (deficit > 0) ? {DeficitW{1'b0}} : deficit;
    end else if ((grant_cells == {GrantW{1'b0}}) &&
                 (blocked_window || blocked_space || blocked_token)) begin
      sch_deficit = deficit;
    end else if (!demand_left && (deficit_after > 0)) begin
      sch_deficit = {DeficitW{1'b0}};
    end else begin
      sch_deficit = deficit_after;
    end
  end

  assign sch_we = visit;
  assign sch_win = win_s1;
  assign sch_limit = limit + {{(RSF_SEQ_W - GrantW) {1'b0}}, grant_cells};
  assign sch_freed = freed + freed_step;
  assign sch_hint = demand_left;
  assign sch_wait = demand_left && (grant_cells == {GrantW{1'b0}}) &&
                    (blocked_window || blocked_space);
  assign sch_add = {{(ReserveW - GrantW) {1'b0}}, grant_cells};
  assign sch_release = visit ? freed_step[ReserveW-1:0] : {ReserveW{1'b0}};

  // message trigger: a completion grant, or limit moved since last sent
  rsf_seqcmp_chk u_moved_cmp (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (lat),
      .use_valid (visit),
      .a         (sch_limit),
      .b         (sent_limit),
      .diff      (moved),
      .a_behind_b(moved_behind),
      .equal     (unused_moved_cmp_equal),
      .tv_req    (tv_req),
      .err       (cmp_err[4]),
      .tv_done   (unused_moved_cmp_tv_done)
  );

  generate
    for (w = 0; w < RSF_NUM_EP; w = w + 1) begin : g_trigger
      assign sch_trigger[w] = visit && (win_s1[RSF_WIN_W-1:RSF_CLASS_W] == w[RSF_EP_W-1:0]) &&
          ((need_completion && completion_ok) || (!moved_behind && (moved >= LimitMoveMin)));
    end
  endgenerate

  // Idle credit reclaim. A completion grant held back by credit space for a
  // refresh period makes us ask idle windows of its tier and below to resync.
  assign starve_see = visit && need_completion && !completion_ok && !blocked_window &&
                      blocked_space;
  assign completion_made = visit && need_completion && completion_ok;
  assign starve_fire = starve_active && (starve_timer >= csr_refresh);
  assign starve_d = (completion_made || !active) ? {(RSF_TMO_W + 2) {1'b0}} : {
    starve_active || starve_see,
    starve_gc || (starve_see && gc_mask[win_s1]),
    starve_fire ? {RSF_TMO_W{1'b0}} :
    (starve_active && (starve_timer != {RSF_TMO_W{1'b1}})) ? starve_timer + 1'b1 : starve_timer
  };

  rsf_preg #(
      .WIDTH(RSF_TMO_W + 2)
  ) u_starve (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (starve_d),
      .q    ({starve_active, starve_gc, starve_timer}),
      .err  (starve_err)
  );

  assign reclaim_mask = !starve_fire ? {RSF_NUM_WIN{1'b0}} :
                        starve_gc ? {RSF_NUM_WIN{1'b1}} : ~gc_mask;

  // token bucket, csr_drain_rate cells per 1,024 cycles
  assign token_sum = {1'b0, token_q} + {{(TokenW + 1 - RSF_TMO_W) {1'b0}}, csr_drain_rate} -
                     ({{(TokenW + 1 - GrantW) {1'b0}}, grant_cells} << TokenFracW);
  assign token_d = (token_sum > TokenFull) ? TokenFull[TokenW-1:0] : token_sum[TokenW-1:0];

  rsf_preg #(
      .WIDTH(TokenW)
  ) u_token (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (token_d),
      .q    (token_q),
      .err  (token_err)
  );

  assign sch_parity_err = gc_err | be_err | pick_err | token_err | starve_err;
  assign sch_tvec_err   = |cmp_err;

endmodule
