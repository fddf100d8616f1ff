// Active lists, turn register, token bucket and idle reclaim timer of the
// grant scheduler. Windows with demand wait in one of two FIFOs, guaranteed
// credit before best effort, and a visit that leaves demand puts its window
// back at the tail. A window short only of tokens keeps the turn in a
// register instead and is the only one of its tier visited until its deficit
// is spent. A GC visit blocked by its window or by credit space lets one BE
// visit go next, so a blocked GC window never stops the best-effort tier.
module rsf_crd_sched (
    clk,
    rst_n,
    lat,
    active,
    clear,
    csr_class_mode,
    csr_drain_rate,
    csr_refresh,
    push_valid,
    push_win,
    push_keep,
    push_visit,
    pick_valid,
    pick_win,
    pick_cont,
    pick_take,
    visit_done,
    visit_win,
    visit_gc,
    turn_free,
    visit_blocked,
    grant_cells,
    completion,
    starve_see,
    tokens,
    reclaim_fire,
    reclaim_all,
    list_overflow,
    parity_err
);

  // The shared include files hold constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  `include "rsf_cell.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer GrantW = 7;
  localparam integer TokenFracW = 10;
  localparam integer TokenIntW = 8;
  localparam integer TokenW = TokenFracW + TokenIntW;
  localparam integer TokenCap = 64;
  localparam [GrantW-1:0] Window = RSF_WINDOW[GrantW-1:0];
  localparam [TokenW:0] TokenFull = {TokenCap[TokenIntW:0], {TokenFracW{1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire lat;
  input wire active;
  input wire clear;
  input wire [RSF_NUM_CLASSES*RSF_MODE_W-1:0] csr_class_mode;
  input wire [RSF_TMO_W-1:0] csr_drain_rate;
  input wire [RSF_TMO_W-1:0] csr_refresh;
  input wire push_valid;
  input wire [RSF_WIN_W-1:0] push_win;
  input wire push_keep;
  input wire push_visit;
  output wire pick_valid;
  output wire [RSF_WIN_W-1:0] pick_win;
  output wire pick_cont;
  input wire pick_take;
  input wire visit_done;
  input wire [RSF_WIN_W-1:0] visit_win;
  input wire visit_gc;
  output wire turn_free;
  input wire visit_blocked;
  input wire [GrantW-1:0] grant_cells;
  input wire completion;
  input wire starve_see;
  output wire [GrantW-1:0] tokens;
  output wire reclaim_fire;
  output wire reclaim_all;
  output wire list_overflow;
  output wire parity_err;

  wire [RSF_NUM_WIN-1:0] inlist_q;
  reg  [RSF_NUM_WIN-1:0] inlist_d;
  wire                   push_gc;
  wire                   push_ok;
  wire                   turn_valid;
  wire [  RSF_WIN_W-1:0] turn_win;
  reg  [    RSF_WIN_W:0] turn_d;
  wire                   turn_gc;
  wire                   turn_wait;
  wire                   turn_fly;
  wire                   turn_end;
  wire                   turn_take;
  wire                   turn_bump;
  wire                   hint_drop;
  wire [3*RSF_WIN_W+2:0] picked_q;
  wire                   next_gc;
  wire                   gc_hold;
  wire                   be_hold;
  wire                   gc_ready;
  wire                   be_ready;
  wire                   list_push;
  wire [  RSF_WIN_W-1:0] list_win;
  wire                   list_gc;
  wire [  RSF_WIN_W-1:0] gc_head;
  wire [  RSF_WIN_W-1:0] be_head;
  wire                   gc_empty;
  wire                   be_empty;
  wire                   gc_full;
  wire                   be_full;
  wire                   pick_gc;
  wire                   pop_gc;
  wire                   pop_be;
  wire                   prefer_be_q;
  wire                   prefer_be_d;
  wire [     TokenW-1:0] token_q;
  wire [     TokenW-1:0] token_d;
  wire [       TokenW:0] token_sum;
  wire                   starve_active;
  wire                   starve_gc;
  wire [  RSF_TMO_W-1:0] starve_timer;
  wire [  RSF_TMO_W+1:0] starve_d;
  wire [     GrantW-1:0] spend_q;
  wire [  TokenIntW-1:0] token_left;
  wire [            8:0] reg_err;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [            6:0] unused_gc_count;
  wire [            6:0] unused_be_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // list membership
  assign push_gc = csr_class_mode[push_win[RSF_CLASS_W-1:0]*RSF_MODE_W+:RSF_MODE_W] == RSF_MODE_GC;

  // Windows picked in the last three cycles, newest in the low bits. Any
  // other push of a window whose visit is in flight comes from a request that
  // the visit has already seen, so we drop it and let the visit's own push
  // decide between the list and the turn.
  rsf_preg #(
      .WIDTH(3 * RSF_WIN_W + 3)
  ) u_picked (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({picked_q[2*RSF_WIN_W+1:0], pick_take, pick_win}),
      .q    (picked_q),
      .err  (reg_err[8])
  );

  assign hint_drop = !push_visit &&
      ((picked_q[RSF_WIN_W] && (picked_q[RSF_WIN_W-1:0] == push_win)) ||
       (picked_q[2*RSF_WIN_W+1] && (picked_q[RSF_WIN_W+1+:RSF_WIN_W] == push_win)) ||
       (picked_q[3*RSF_WIN_W+2] && (picked_q[2*RSF_WIN_W+2+:RSF_WIN_W] == push_win)));

  // The turn holder is waiting while it is marked in a list and in flight
  // otherwise.
  assign turn_gc = csr_class_mode[turn_win[RSF_CLASS_W-1:0]*RSF_MODE_W+:RSF_MODE_W] == RSF_MODE_GC;
  assign turn_wait = turn_valid && inlist_q[turn_win];
  assign turn_fly = turn_valid && !inlist_q[turn_win];
  assign turn_end = turn_fly && push_visit && (push_win == turn_win);

  // A GC window takes the turn from a BE holder, which goes back to its list.
  assign turn_take = push_valid && push_keep && active && !inlist_q[push_win] &&
                     (!turn_valid || turn_end || (push_gc && !turn_gc));
  assign turn_bump = turn_take && turn_wait && !turn_end;

  always @* begin
    turn_d = {turn_valid, turn_win};
    if (turn_end) begin
      turn_d[RSF_WIN_W] = 1'b0;
    end
    if (turn_take) begin
      turn_d = {1'b1, push_win};
    end
    if (clear) begin
      turn_d = {(RSF_WIN_W + 1) {1'b0}};
    end
  end

  rsf_preg #(
      .WIDTH(RSF_WIN_W + 1)
  ) u_turn (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (turn_d),
      .q    ({turn_valid, turn_win}),
      .err  (reg_err[7])
  );

  // A visit in s2 may keep the turn when the holder after this cycle is
  // itself, nobody, or a BE window while the visit is GC.
  assign next_gc = csr_class_mode[turn_d[RSF_CLASS_W-1:0]*RSF_MODE_W+:RSF_MODE_W] == RSF_MODE_GC;
  assign turn_free = !turn_d[RSF_WIN_W] || (turn_d[RSF_WIN_W-1:0] == visit_win) ||
                     (visit_gc && !next_gc);

  assign push_ok = push_valid && active && !inlist_q[push_win] && !turn_take && !hint_drop;
  assign list_push = push_ok || turn_bump;
  assign list_win = turn_bump ? turn_win : push_win;
  assign list_gc = turn_bump ? 1'b0 : push_gc;

  always @* begin
    inlist_d = inlist_q;
    if (pick_take) begin
      inlist_d[pick_win] = 1'b0;
    end
    if (push_ok || turn_take) begin
      inlist_d[push_win] = 1'b1;
    end
    if (clear) begin
      inlist_d = {RSF_NUM_WIN{1'b0}};
    end
  end

  rsf_preg #(
      .WIDTH(RSF_NUM_WIN)
  ) u_inlist (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (inlist_d),
      .q    (inlist_q),
      .err  (reg_err[0])
  );

  // A holder of the turn stands in for the head of its list, and a GC
  // holder stops the BE tier as well.
  assign gc_hold = turn_valid && turn_gc;
  assign be_hold = turn_valid && !turn_gc;
  assign gc_ready = gc_hold ? turn_wait : !gc_empty;
  assign be_ready = !gc_hold && (be_hold ? turn_wait : !be_empty);

  // Both lists are drained while the endpoint is disabled and quiet. A
  // disable clears the in-list bits at once but pops one entry a cycle, and
  // a short one would leave stale entries behind for the next life. The
  // quiet period is longer than the 64 cycles a full drain takes.
  assign pop_gc = (pick_take && pick_gc && !gc_hold) || (!active && !gc_empty);
  assign pop_be = (pick_take && !pick_gc && !be_hold) || (!active && !be_empty);

  rsf_fifo #(
      .WIDTH(RSF_WIN_W),
      .DEPTH(RSF_NUM_WIN),
      .CNT_W(7)
  ) u_gc_list (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .push (list_push && list_gc),
      .wdata(list_win),
      .pop  (pop_gc),
      .rdata(gc_head),
      .full (gc_full),
      .empty(gc_empty),
      .count(unused_gc_count),
      .err  (reg_err[1])
  );

  rsf_fifo #(
      .WIDTH(RSF_WIN_W),
      .DEPTH(RSF_NUM_WIN),
      .CNT_W(7)
  ) u_be_list (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .push (list_push && !list_gc),
      .wdata(list_win),
      .pop  (pop_be),
      .rdata(be_head),
      .full (be_full),
      .empty(be_empty),
      .count(unused_be_count),
      .err  (reg_err[2])
  );

  assign list_overflow = list_push && (list_gc ? gc_full : be_full);

  // pick, GC first
  assign pick_gc = gc_ready && !(prefer_be_q && be_ready);
  assign pick_valid = active && !clear && (gc_ready || be_ready);
  assign pick_win = (pick_gc ? gc_hold : be_hold) ? turn_win : pick_gc ? gc_head : be_head;
  assign pick_cont = pick_gc ? gc_hold : be_hold;
  assign prefer_be_d = (visit_done && visit_gc && visit_blocked) ||
                       (prefer_be_q && !(pick_take && !pick_gc));

  rsf_preg #(
      .WIDTH(1)
  ) u_prefer (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (prefer_be_d),
      .q    (prefer_be_q),
      .err  (reg_err[3])
  );

  // token bucket, csr_drain_rate cells per 1,024 cycles
  // A grant is taken out of the bucket one cycle late, from a flop, because
  // it is decided late in s2. Until then it is held back from the tokens
  // offered, so the next visit cannot spend it again.
  rsf_preg #(
      .WIDTH(GrantW)
  ) u_spend (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (grant_cells),
      .q    (spend_q),
      .err  (reg_err[6])
  );

  assign token_sum = {1'b0, token_q} + {{(TokenW + 1 - RSF_TMO_W) {1'b0}}, csr_drain_rate} -
                     ({{(TokenW + 1 - GrantW) {1'b0}}, spend_q} << TokenFracW);
  assign token_d = (token_sum > TokenFull) ? TokenFull[TokenW-1:0] : token_sum[TokenW-1:0];
  assign token_left = token_q[TokenW-1:TokenFracW] - {{(TokenIntW - GrantW) {1'b0}}, spend_q};
  assign tokens = (token_left > {1'b0, Window}) ? Window : token_left[GrantW-1:0];

  rsf_preg #(
      .WIDTH(TokenW)
  ) u_token (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (token_d),
      .q    (token_q),
      .err  (reg_err[4])
  );

  // Idle credit reclaim. A completion grant held back by credit space for a
  // refresh period makes us ask idle windows of its tier and below to resync.
  assign reclaim_fire = starve_active && (starve_timer >= csr_refresh);
  assign reclaim_all = starve_gc;
  assign starve_d = (completion || !active) ? {(RSF_TMO_W + 2) {1'b0}} : {
    starve_active || starve_see,
    starve_gc || (starve_see && visit_gc),
    reclaim_fire ? {RSF_TMO_W{1'b0}} :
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
      .err  (reg_err[5])
  );

  assign parity_err = |reg_err;

endmodule
