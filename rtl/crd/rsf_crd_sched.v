// Active lists, token bucket and idle reclaim timer of the grant scheduler.
// Windows with demand wait in one of two FIFOs, guaranteed credit before
// best effort, and a visit that leaves demand puts its window back at the
// tail. A GC visit blocked by its window or by credit space lets one BE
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
    pick_valid,
    pick_win,
    pick_take,
    visit_done,
    visit_gc,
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
  output wire pick_valid;
  output wire [RSF_WIN_W-1:0] pick_win;
  input wire pick_take;
  input wire visit_done;
  input wire visit_gc;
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
  wire [            6:0] reg_err;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [            6:0] unused_gc_count;
  wire [            6:0] unused_be_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // list membership
  assign push_gc = csr_class_mode[push_win[RSF_CLASS_W-1:0]*RSF_MODE_W+:RSF_MODE_W] == RSF_MODE_GC;
  assign push_ok = push_valid && active && !inlist_q[push_win];

  always @* begin
    inlist_d = inlist_q;
    if (pick_take) begin
      inlist_d[pick_win] = 1'b0;
    end
    if (push_ok) begin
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

  // Both lists are drained while the endpoint is disabled.
  assign pop_gc = (pick_take && pick_gc) || (clear && !gc_empty);
  assign pop_be = (pick_take && !pick_gc) || (clear && !be_empty);

  rsf_fifo #(
      .WIDTH(RSF_WIN_W),
      .DEPTH(RSF_NUM_WIN),
      .CNT_W(7)
  ) u_gc_list (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .push (push_ok && push_gc),
      .wdata(push_win),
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
      .push (push_ok && !push_gc),
      .wdata(push_win),
      .pop  (pop_be),
      .rdata(be_head),
      .full (be_full),
      .empty(be_empty),
      .count(unused_be_count),
      .err  (reg_err[2])
  );

  assign list_overflow = push_ok && (push_gc ? gc_full : be_full);

  // pick, GC first
  assign pick_gc = !gc_empty && !(prefer_be_q && !be_empty);
  assign pick_valid = active && !clear && (!gc_empty || !be_empty);
  assign pick_win = pick_gc ? gc_head : be_head;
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
