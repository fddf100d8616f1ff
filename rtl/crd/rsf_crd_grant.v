// Grant decision for one scheduler visit of a window.
// The first visit of a turn adds the class quantum to the deficit. A visit
// makes a completion grant up to pkt_end, or as many extra 4-cell units as
// the deficit, the queue, the 64-cell window, the 36-cell completion reserve
// and the token bucket all allow. When only the tokens fall short, keep asks
// the scheduler to leave the turn with this window, so a later visit spends
// the rest of the deficit without a new quantum.
module rsf_crd_grant (
    clk,
    rst_n,
    lat,
    tv_req,
    check,
    visit,
    cont,
    turn_free,
    limit,
    freed,
    pkt_end,
    next_seq,
    backlog,
    deficit,
    quantum,
    room,
    tokens,
    grant_cells,
    completion,
    deficit_new,
    demand_left,
    keep,
    starve_see,
    room_short,
    demand,
    tvec_err
);

  // The shared include files hold constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DeficitW = 10;
  localparam integer RoomW = 10;
  localparam integer GrantW = 7;
  localparam [GrantW-1:0] Window = RSF_WINDOW[GrantW-1:0];
  localparam [GrantW-1:0] Unit = RSF_GRANT_UNIT[GrantW-1:0];
  localparam [GrantW-1:0] UnitRound = Unit - 1'b1;
  localparam [GrantW-1:0] UnitMask = ~UnitRound;
  localparam [RoomW-1:0] Reserve = RSF_COMPL_RESERVE[RoomW-1:0];
  localparam [RoomW-1:0] ReserveUnit = Reserve + RSF_GRANT_UNIT[RoomW-1:0];
  localparam signed [DeficitW-1:0] DeficitMax = {1'b0, {(DeficitW - 1) {1'b1}}};
  localparam signed [DeficitW:0] DeficitMaxWide = {2'b00, {(DeficitW - 1) {1'b1}}};

  input wire clk;
  input wire rst_n;
  input wire lat;
  input wire tv_req;
  input wire check;
  input wire visit;
  input wire cont;
  input wire turn_free;
  input wire [RSF_SEQ_W-1:0] limit;
  input wire [RSF_SEQ_W-1:0] freed;
  input wire [RSF_SEQ_W-1:0] pkt_end;
  input wire [RSF_SEQ_W-1:0] next_seq;
  input wire [RSF_SEQ_W-1:0] backlog;
  input wire [DeficitW-1:0] deficit;
  input wire [RSF_QUANTUM_W-1:0] quantum;
  input wire [RoomW-1:0] room;
  input wire [GrantW-1:0] tokens;
  output wire [GrantW-1:0] grant_cells;
  output wire completion;
  output reg [DeficitW-1:0] deficit_new;
  output wire demand_left;
  output wire keep;
  output wire starve_see;
  output wire room_short;
  output wire demand;
  output wire tvec_err;

  wire        [RSF_SEQ_W-1:0] held;
  wire        [RSF_SEQ_W-1:0] end_gap;
  wire                        end_behind;
  wire                        end_equal;
  wire        [RSF_SEQ_W-1:0] ahead;
  wire                        limit_behind;
  wire        [RSF_SEQ_W-1:0] queue_gap;
  wire        [          2:0] cmp_err;
  wire        [   GrantW-1:0] window_room;
  wire signed [   DeficitW:0] deficit_sum;
  wire signed [ DeficitW-1:0] deficit_visit;
  wire signed [ DeficitW-1:0] deficit_in;
  wire signed [ DeficitW-1:0] deficit_after;
  wire                        need_completion;
  wire                        need_extra;
  wire                        end_far;
  wire        [   GrantW-1:0] completion_cells;
  wire                        completion_ok;
  wire        [   GrantW-1:0] queue_cells;
  wire        [   GrantW-1:0] deficit_cells;
  wire        [   GrantW-1:0] window_cells;
  wire        [   GrantW-1:0] space_cells;
  wire        [   GrantW-1:0] token_cells;
  wire        [   GrantW-1:0] queue_deficit_cells;
  wire        [   GrantW-1:0] window_space_cells;
  wire        [   GrantW-1:0] want_cells;
  wire        [   GrantW-1:0] extra_cells;
  wire                        blocked_window;
  wire                        blocked_space;
  wire                        blocked_token;
  wire                        keep_extra;
  wire                        keep_wait;
  wire                        keep_done;

  // Comparator outputs we do not need at this site
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        unused_held_behind;
  wire                        unused_held_equal;
  wire                        unused_ahead_equal;
  wire        [          2:0] unused_tv_done;
  /* verilator lint_on UNUSEDSIGNAL */

  rsf_seqcmp_chk u_held_cmp (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (lat),
      .use_valid (check),
      .a         (limit),
      .b         (freed),
      .diff      (held),
      .a_behind_b(unused_held_behind),
      .equal     (unused_held_equal),
      .tv_req    (tv_req),
      .err       (cmp_err[0]),
      .tv_done   (unused_tv_done[0])
  );

  rsf_seqcmp_chk u_end_cmp (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (lat),
      .use_valid (check),
      .a         (pkt_end),
      .b         (limit),
      .diff      (end_gap),
      .a_behind_b(end_behind),
      .equal     (end_equal),
      .tv_req    (tv_req),
      .err       (cmp_err[1]),
      .tv_done   (unused_tv_done[1])
  );

  // The queue end is next_seq + backlog with backlog up to 4,095, which a
  // modular compare cannot judge, so we compare backlog with limit - next_seq.
  rsf_seqcmp_chk u_ahead_cmp (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (lat),
      .use_valid (check),
      .a         (limit),
      .b         (next_seq),
      .diff      (ahead),
      .a_behind_b(limit_behind),
      .equal     (unused_ahead_equal),
      .tv_req    (tv_req),
      .err       (cmp_err[2]),
      .tv_done   (unused_tv_done[2])
  );

  assign tvec_err = |cmp_err;

  // room in the window
  assign window_room = (held > {{(RSF_SEQ_W - GrantW) {1'b0}}, Window}) ? {GrantW{1'b0}} :
                       Window - held[GrantW-1:0];

  // DRR quantum, once per turn
  assign deficit_in = deficit;
  assign deficit_sum = {deficit_in[DeficitW-1], deficit_in} + $signed(
      {{(DeficitW + 1 - RSF_QUANTUM_W) {1'b0}}, cont ? {RSF_QUANTUM_W{1'b0}} : quantum}
  );
  assign deficit_visit = (deficit_sum > DeficitMaxWide) ? DeficitMax : deficit_sum[DeficitW-1:0];

  // completion grant, rounded up to whole units
  assign need_completion = !end_behind && !end_equal;
  assign need_extra = !limit_behind && (backlog > ahead);
  assign queue_gap = backlog - ahead;
  assign end_far = end_gap > {{(RSF_SEQ_W - GrantW) {1'b0}}, Window};
  assign completion_cells = (end_gap[GrantW-1:0] + UnitRound) & UnitMask;
  assign completion_ok = !end_far && (completion_cells <= window_room) &&
                         ({{(RoomW - GrantW) {1'b0}}, completion_cells} <= room) &&
                         (completion_cells <= tokens) && (deficit_visit > 0);

  // extra units
  assign queue_cells = (queue_gap > {{(RSF_SEQ_W - GrantW) {1'b0}}, Window}) ? Window :
                       ((queue_gap[GrantW-1:0] + UnitRound) & UnitMask);
  assign deficit_cells = (deficit_visit <= 0) ? {GrantW{1'b0}} : (deficit_visit > $signed(
      {{(DeficitW - GrantW) {1'b0}}, Window}
  )) ? Window : (deficit_visit[GrantW-1:0] & UnitMask);
  assign window_cells = window_room & UnitMask;
  assign space_cells = (room < ReserveUnit) ? {GrantW{1'b0}} :
                       (room - Reserve > {{(RoomW - GrantW) {1'b0}}, Window}) ? Window :
                       (room[GrantW-1:0] - Reserve[GrantW-1:0]) & UnitMask;
  assign token_cells = tokens & UnitMask;

  // Every bound is a whole number of units or zero, so their minimum is too.
  assign queue_deficit_cells = (queue_cells < deficit_cells) ? queue_cells : deficit_cells;
  assign window_space_cells = (window_cells < space_cells) ? window_cells : space_cells;
  assign want_cells = (queue_deficit_cells < window_space_cells) ? queue_deficit_cells :
                      window_space_cells;
  assign extra_cells = (token_cells < want_cells) ? token_cells : want_cells;

  assign grant_cells = !visit ? {GrantW{1'b0}} :
                       need_completion ? (completion_ok ? completion_cells : {GrantW{1'b0}}) :
                       need_extra ? extra_cells : {GrantW{1'b0}};
  assign completion = visit && need_completion && completion_ok;

  assign blocked_window = need_completion ? (end_far || (completion_cells > window_room)) :
                          (window_cells == {GrantW{1'b0}});
  assign blocked_space = need_completion ?
                         ({{(RoomW - GrantW) {1'b0}}, completion_cells} > room) :
                         (space_cells == {GrantW{1'b0}});
  assign blocked_token = need_completion ? (completion_cells > tokens) : (token_cells < want_cells);
  assign demand_left = need_completion ?
      (!completion_ok || (need_extra && (queue_gap > {{(RSF_SEQ_W - GrantW) {1'b0}}, grant_cells}))) :
      (need_extra && (queue_gap > {{(RSF_SEQ_W - GrantW) {1'b0}}, grant_cells}));
  assign room_short = blocked_window || blocked_space;

  // The turn stays while only tokens are short, or after a completion grant
  // that leaves a unit of deficit for the queue behind it.
  assign keep_extra = !need_completion && need_extra && blocked_token;
  assign keep_wait = need_completion && !blocked_window && !blocked_space && blocked_token &&
                     (deficit_visit > 0);
  assign keep_done = completion_ok && demand_left &&
                     (deficit_after >= $signed({{(DeficitW - GrantW) {1'b0}}, Unit}));
  assign keep = visit && turn_free && (keep_extra || keep_wait || (need_completion && keep_done));
  assign demand = need_completion || need_extra;
  assign starve_see = visit && need_completion && !completion_ok && !blocked_window &&
                      blocked_space;

  // deficit write-back
  assign deficit_after = deficit_visit - $signed({{(DeficitW - GrantW) {1'b0}}, grant_cells});

  always @* begin
    if (!need_completion && !need_extra) begin
      deficit_new = (deficit_in > 0) ? {DeficitW{1'b0}} : deficit;
    end else if ((grant_cells == {GrantW{1'b0}}) &&
                 (blocked_window || blocked_space ||
                  (blocked_token && !keep && (deficit_visit > 0)))) begin
      // not served and not holding the turn, so the quantum is not taken
      deficit_new = deficit;
    end else if (!demand_left && (deficit_after > 0)) begin
      deficit_new = {DeficitW{1'b0}};
    end else begin
      deficit_new = deficit_after;
    end
  end

endmodule
