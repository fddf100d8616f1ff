// Window pipeline of the resequencer, one window per cycle.
// Every request (a free, a sync, an arriving cell, a release, a gap scan
// step) reads its window's word from the state table and the copy of the
// credit unit's fields, works out the new word in the third stage and writes
// it back in the fourth. A request to a window that is still in flight takes
// the newer word from the later stages instead of the RAM. The 64 presence
// bits of a window are part of its word, and only the head bits are flops.
module rsf_rob_wpipe (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        lat,
    input  wire [15:0] csr_gap_timeout,
    input  wire        crd_win_upd_valid,
    input  wire [ 5:0] crd_win_upd_win,
    input  wire [11:0] crd_win_upd_limit,
    input  wire [11:0] crd_win_upd_src_next,
    input  wire        crd_win_upd_synced,
    input  wire        free_valid,
    input  wire [ 5:0] free_win,
    input  wire [ 2:0] free_epoch,
    input  wire        sync_valid,
    input  wire [ 5:0] sync_win,
    input  wire [11:0] sync_seq,
    input  wire [ 2:0] sync_epoch,
    output wire        sync_take,
    input  wire        arr_valid,
    input  wire [ 5:0] arr_win,
    input  wire [11:0] arr_seq,
    input  wire [23:0] arr_ts,
    output wire        arr_take,
    input  wire        rel_allow,
    output wire [ 1:0] inflight,
    input  wire        block_valid,
    input  wire [ 5:0] block_win,
    input  wire [63:0] owed,
    input  wire        flush_valid,
    input  wire [ 5:0] flush_win,
    output wire        flush_take,
    input  wire        hold_valid,
    input  wire [ 5:0] hold_win,
    input  wire        w_pending,
    input  wire [ 5:0] w_win,
    input  wire [ 5:0] w_offset,
    input  wire        alloc_any,
    output wire        query_valid,
    output wire [ 3:0] query_src,
    output wire [23:0] query_ts,
    input  wire        query_lost,
    output wire        s3_valid,
    output wire [ 2:0] s3_kind,
    output wire [ 5:0] s3_win,
    output wire [11:0] s3_seq,
    output wire [ 2:0] s3_epoch,
    output wire [11:0] s3_freed,
    output wire [ 3:0] s3_arr_result,
    output wire        s3_release,
    output wire        s3_skip,
    output wire        s3_skip_plane,
    output wire        s3_free_out,
    output wire        s3_drain_dec,
    output wire [ 9:0] s3_drain_add,
    output wire [63:0] s3_flush_row,
    input  wire        tv_req,
    output wire        tv_err,
    output wire        ecc_single,
    output wire        ecc_double_q,
    output wire        err
);

  // Shared constants, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // request kinds
  localparam [2:0] KindNone = 3'd0;
  localparam [2:0] KindFree = 3'd1;
  localparam [2:0] KindSync = 3'd2;
  localparam [2:0] KindArr = 3'd3;
  localparam [2:0] KindRel = 3'd4;
  localparam [2:0] KindScan = 3'd5;
  localparam [2:0] KindSkip = 3'd6;
  localparam [2:0] KindFlush = 3'd7;

  localparam integer ResAccept = 3;

  // state word, laid out in rsf_rob_wnext, and its stamp of the wait start
  localparam integer StateW = 170;
  localparam integer SinceW = 16;

  // credit copy word {src_next, limit}
  localparam integer CopyW = 24;

  // request argument {ts, epoch, seq}
  localparam integer ArgW = 24 + 3 + 12;
  localparam integer CtlW = 1 + 3 + 6;

  localparam integer OffsetW = 6;

  // Issue
  wire                   issue_free;
  wire                   issue_sync;
  wire                   issue_arr;
  wire                   issue_rel;
  wire                   issue_skip;
  wire                   issue_flush;
  wire                   ahead_of_flush;
  wire                   cand_valid_q;
  wire [  RSF_WIN_W-1:0] cand_idx_q;
  wire                   cand_err;
  wire                   hint_valid_q;
  wire [  RSF_WIN_W-1:0] hint_win_q;
  wire [  RSF_SEQ_W-1:0] hint_exp_q;
  wire                   hint_set;
  wire                   hint_again;
  wire                   hint_err;
  wire                   ask_valid;
  wire                   ask_valid_q;
  wire [  RSF_WIN_W-1:0] ask_win_q;
  wire [  RSF_SEQ_W-1:0] ask_exp_q;
  wire [           23:0] ask_ts_q;
  wire                   ask_err;
  wire                   ask2_valid_q;
  wire [  RSF_WIN_W-1:0] ask2_win_q;
  wire [  RSF_SEQ_W-1:0] ask2_exp_q;
  wire                   ask3_valid_q;
  wire [  RSF_WIN_W-1:0] ask3_win_q;
  wire [  RSF_SEQ_W-1:0] ask3_exp_q;
  wire                   ask_wait_err;
  wire                   block_q;
  wire                   issue_scan;
  wire                   issue_any;
  reg  [            2:0] issue_kind;
  reg  [  RSF_WIN_W-1:0] issue_win;
  wire [       ArgW-1:0] issue_arg;
  wire [RSF_NUM_WIN-1:0] rel_req;
  wire [RSF_NUM_WIN-1:0] rel_busy;
  wire [  RSF_WIN_W-1:0] rel_idx;
  wire                   rel_any;
  wire [RSF_NUM_WIN-1:0] rel_grant_unused;
  wire                   arb_err;
  wire [  RSF_WIN_W-1:0] scan_q;
  wire [     SinceW-1:0] now_q;

  // Stages
  wire [       CtlW-1:0] s1_ctl_q;
  wire [       CtlW-1:0] s2_ctl_q;
  wire [       ArgW-1:0] s1_arg_q;
  wire [       ArgW-1:0] s2_arg_q;
  wire                   s1_valid;
  wire [            2:0] s1_kind;
  wire [  RSF_WIN_W-1:0] s1_win;
  wire                   s2_valid;
  wire [            2:0] s2_kind;
  wire [  RSF_WIN_W-1:0] s2_win;
  wire [           11:0] s2_seq;
  wire [            2:0] s2_epoch_arg;
  wire [           23:0] s2_ts;

  // Stage 1 read
  wire [     StateW-1:0] s3_state_q;
  wire                   syn;
  wire                   read_single;
  wire                   read_err;

  // Flop state
  wire [RSF_NUM_WIN-1:0] head_q;
  reg  [RSF_NUM_WIN-1:0] head_d;
  wire                   s3_head_q;
  wire                   s3_sync_q;
  wire [ RSF_WINDOW-1:0] s3_flush_row_q;
  wire                   head_err;

  // Stage 2
  wire [     StateW-1:0] st;
  wire [      CopyW-1:0] cp;
  wire [ RSF_WINDOW-1:0] row;
  wire [  RSF_SEQ_W-1:0] exp_q;
  wire [           23:0] ask_ts;
  wire [     StateW-1:0] new_st;
  wire [            2:0] epoch_n;
  wire [  RSF_SEQ_W-1:0] freed_n;
  wire [  RSF_SEQ_W-1:0] out_seq;
  wire                   head_n;
  wire [            3:0] arr_result;
  wire                   release_cell;
  wire                   skip;
  wire                   skip_plane;
  wire                   free_out;
  wire                   drain_dec;
  wire [            9:0] drain_add;
  wire [            7:0] ctl_err;

  // Issue, frees first because they have no backpressure
  assign rel_req = head_q & ~rel_busy;
  assign issue_free = free_valid;
  assign issue_sync = ~free_valid & sync_valid;
  assign issue_arr = ~free_valid & ~sync_valid & arr_valid;
  assign ahead_of_flush = free_valid | sync_valid | arr_valid;
  assign issue_flush = ~ahead_of_flush & flush_valid & rel_allow;
  assign issue_skip = ~ahead_of_flush & ~flush_valid & hint_valid_q & rel_allow;
  assign issue_rel = ~ahead_of_flush & ~flush_valid & ~hint_valid_q & cand_valid_q & rel_allow;
  assign issue_scan = ~ahead_of_flush & ~flush_valid & ~hint_valid_q & ~cand_valid_q & rel_allow;
  assign issue_any = issue_free | issue_sync | issue_arr | issue_flush | issue_skip | issue_rel | issue_scan;
  assign sync_take = issue_sync;
  assign arr_take = issue_arr;
  assign flush_take = issue_flush;

  always @* begin
    issue_kind = KindNone;
    issue_win  = scan_q;
    if (issue_free) begin
      issue_kind = KindFree;
      issue_win  = free_win;
    end else if (issue_sync) begin
      issue_kind = KindSync;
      issue_win  = sync_win;
    end else if (issue_arr) begin
      issue_kind = KindArr;
      issue_win  = arr_win;
    end else if (issue_flush) begin
      issue_kind = KindFlush;
      issue_win  = flush_win;
    end else if (issue_skip) begin
      issue_kind = KindSkip;
      issue_win  = hint_win_q;
    end else if (issue_rel) begin
      issue_kind = KindRel;
      issue_win  = cand_idx_q;
    end else if (issue_scan) begin
      issue_kind = KindScan;
    end
  end

  // Scans and frees carry no sequence, and it is zeroed for them because an
  // idle arrival sequence is unknown and reaches the stage-3 parity.
  // Fields a request does not use are zero, because the idle inputs are
  // unknown and the argument stages hold parity.
  assign issue_arg = {
    issue_arr ? arr_ts : 24'd0,
    issue_free ? free_epoch : issue_sync ? sync_epoch : {RSF_EPOCH_W{1'b0}},
    issue_sync ? sync_seq : issue_skip ? hint_exp_q : issue_arr ? arr_seq : {RSF_SEQ_W{1'b0}}
  };

  rsf_rr_arb #(
      .N    (RSF_NUM_WIN),
      .IDX_W(RSF_WIN_W)
  ) u_rel_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .lat      (lat),
      .req      (rel_req),
      .advance  (issue_rel),
      .grant    (rel_grant_unused),
      .grant_idx(rel_idx),
      .any      (rel_any),
      .err      (arb_err)
  );

  // The granted window is registered and issued in a later cycle, which
  // keeps the 64-way arbiter out of the issue path. A stale grant is
  // harmless because a release checks its head bit again in stage 2.
  rsf_preg #(
      .WIDTH(1 + RSF_WIN_W)
  ) u_cand (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({rel_any & ~issue_rel, rel_idx}),
      .q    ({cand_valid_q, cand_idx_q}),
      .err  (cand_err)
  );

  rsf_preg #(
      .WIDTH(RSF_WIN_W)
  ) u_scan (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (issue_scan),
      .d    (scan_q + 1'b1),
      .q    (scan_q),
      .err  (ctl_err[0])
  );

  rsf_preg #(
      .WIDTH(SinceW)
  ) u_now (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (now_q + 1'b1),
      .q    (now_q),
      .err  (ctl_err[1])
  );

  // Stages 1 and 2
  rsf_preg #(
      .WIDTH(2 * CtlW)
  ) u_ctl (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({s1_ctl_q, issue_any, issue_kind, issue_win}),
      .q    ({s2_ctl_q, s1_ctl_q}),
      .err  (ctl_err[2])
  );

  // The arguments load only with a request, because an idle issue slot
  // carries unknown bits that would load X into the parity.
  rsf_preg #(
      .WIDTH(ArgW)
  ) u_s1_arg (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (issue_any),
      .d    (issue_arg),
      .q    (s1_arg_q),
      .err  (ctl_err[6])
  );

  rsf_preg #(
      .WIDTH(ArgW)
  ) u_s2_arg (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (s1_valid),
      .d    (s1_arg_q),
      .q    (s2_arg_q),
      .err  (ctl_err[7])
  );

  assign {s1_valid, s1_kind, s1_win}   = s1_ctl_q;
  assign {s2_valid, s2_kind, s2_win}   = s2_ctl_q;
  assign {s2_ts, s2_epoch_arg, s2_seq} = s2_arg_q;

  // Windows with a release in flight are not granted again
  genvar w;
  generate
    for (w = 0; w < RSF_NUM_WIN; w = w + 1) begin : g_busy
      assign rel_busy[w] = (s1_valid && s1_kind == KindRel && s1_win == w) ||
                           (s2_valid && s2_kind == KindRel && s2_win == w) ||
                           (s3_valid && s3_kind == KindRel && s3_win == w);
    end
  endgenerate

  assign inflight = {1'b0, s1_valid && (s1_kind == KindRel || s1_kind >= KindScan)} +
                    {1'b0, s2_valid && (s2_kind == KindRel || s2_kind >= KindScan)} +
                    {1'b0, s3_valid && (s3_kind == KindRel || s3_kind >= KindScan)};

  // Window word and credit copy of stage 1, with the newer writes forwarded
  rsf_rob_wread u_read (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lat                 (lat),
      .crd_win_upd_valid   (crd_win_upd_valid),
      .crd_win_upd_win     (crd_win_upd_win),
      .crd_win_upd_limit   (crd_win_upd_limit),
      .crd_win_upd_src_next(crd_win_upd_src_next),
      .crd_win_upd_synced  (crd_win_upd_synced),
      .block_valid         (block_valid),
      .block_win           (block_win),
      .owed                (owed),
      .issue_any           (issue_any),
      .issue_win           (issue_win),
      .s1_win              (s1_win),
      .s2_valid            (s2_valid),
      .s2_win              (s2_win),
      .s3_valid            (s3_valid),
      .s3_win              (s3_win),
      .s3_state_q          (s3_state_q),
      .st                  (st),
      .cp                  (cp),
      .syn                 (syn),
      .block_q             (block_q),
      .ecc_single          (read_single),
      .ecc_double_q        (ecc_double_q),
      .err                 (read_err)
  );

  // Stage 2, the new window word
  rsf_rob_wnext u_next (
      .clk            (clk),
      .rst_n          (rst_n),
      .lat            (lat),
      .tv_req         (tv_req),
      .csr_gap_timeout(csr_gap_timeout),
      .now_q          (now_q),
      .st             (st),
      .cp             (cp),
      .syn            (syn),
      .s2_valid       (s2_valid),
      .s2_kind        (s2_kind),
      .s2_win         (s2_win),
      .s2_seq         (s2_seq),
      .s2_epoch_arg   (s2_epoch_arg),
      .s2_ts          (s2_ts),
      .block_q        (block_q),
      .hold_valid     (hold_valid),
      .hold_win       (hold_win),
      .w_pending      (w_pending),
      .w_win          (w_win),
      .w_offset       (w_offset),
      .s3_accept      (s3_valid && s3_arr_result[ResAccept]),
      .s3_win         (s3_win),
      .s3_offset      (s3_seq[OffsetW-1:0]),
      .alloc_any      (alloc_any),
      .hint_valid_q   (hint_valid_q),
      .row            (row),
      .exp_q          (exp_q),
      .ask_valid      (ask_valid),
      .ask_ts         (ask_ts),
      .hint_again     (hint_again),
      .new_st         (new_st),
      .epoch_n        (epoch_n),
      .freed_n        (freed_n),
      .out_seq        (out_seq),
      .head_n         (head_n),
      .arr_result     (arr_result),
      .release_cell   (release_cell),
      .skip           (skip),
      .skip_plane     (skip_plane),
      .free_out       (free_out),
      .drain_dec      (drain_dec),
      .drain_add      (drain_add),
      .tv_err         (tv_err)
  );

  // plane-order question and its answer

  rsf_preg #(
      .WIDTH(1 + RSF_WIN_W + RSF_SEQ_W + 24)
  ) u_ask (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({ask_valid, s2_win, exp_q, ask_ts}),
      .q    ({ask_valid_q, ask_win_q, ask_exp_q, ask_ts_q}),
      .err  (ask_err)
  );

  assign query_valid = ask_valid_q;
  assign query_src   = ask_win_q[RSF_WIN_W-1:RSF_CLASS_W];
  assign query_ts    = ask_ts_q;

  // The stamps come out of their tables two cycles after the question
  rsf_preg #(
      .WIDTH(2 * (1 + RSF_WIN_W + RSF_SEQ_W))
  ) u_ask_wait (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({ask2_valid_q, ask2_win_q, ask2_exp_q, ask_valid_q, ask_win_q, ask_exp_q}),
      .q    ({ask3_valid_q, ask3_win_q, ask3_exp_q, ask2_valid_q, ask2_win_q, ask2_exp_q}),
      .err  (ask_wait_err)
  );


  assign hint_set = ask3_valid_q & query_lost & ~hint_valid_q & ~hint_again;

  rsf_preg #(
      .WIDTH(1 + RSF_WIN_W + RSF_SEQ_W)
  ) u_hint (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (hint_set | hint_again | issue_skip),
      .d    (hint_again ? {1'b1, s2_win, s2_seq} : {hint_set, ask3_win_q, ask3_exp_q}),
      .q    ({hint_valid_q, hint_win_q, hint_exp_q}),
      .err  (hint_err)
  );

  // Stage 3, write back and results. The window fields are zeroed without a
  // valid stage 2 because they are unknown after reset and would load X
  // into the parity.
  rsf_preg #(
      .WIDTH(1 + 3 + RSF_WIN_W + RSF_SEQ_W + 3 + RSF_SEQ_W + 4 + 6 + 10 + 1)
  ) u_s3 (
      .clk(clk),
      .rst_n(rst_n),
      .lat(lat),
      .en(1'b1),
      .d({
        s2_valid,
        s2_valid ? {s2_kind, s2_win, out_seq, epoch_n, freed_n} :
            {(3 + RSF_WIN_W + RSF_SEQ_W + 3 + RSF_SEQ_W){1'b0}},
        arr_result & {4{s2_valid}},
        release_cell & s2_valid,
        skip & s2_valid,
        skip_plane & s2_valid,
        free_out & s2_valid,
        drain_dec & s2_valid,
        s2_valid && s2_kind == KindSync,
        drain_add,
        head_n & s2_valid
      }),
      .q({
        s3_valid,
        s3_kind,
        s3_win,
        s3_seq,
        s3_epoch,
        s3_freed,
        s3_arr_result,
        s3_release,
        s3_skip,
        s3_skip_plane,
        s3_free_out,
        s3_drain_dec,
        s3_sync_q,
        s3_drain_add,
        s3_head_q
      }),
      .err(ctl_err[3])
  );

  rsf_preg #(
      .WIDTH(StateW)
  ) u_s3_state (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (s2_valid),
      .d    (new_st),
      .q    (s3_state_q),
      .err  (ctl_err[4])
  );

  rsf_preg #(
      .WIDTH(RSF_WINDOW)
  ) u_s3_flush (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (s2_valid && s2_kind == KindSync),
      .d    (row),
      .q    (s3_flush_row_q),
      .err  (ctl_err[5])
  );

  assign s3_flush_row = s3_flush_row_q & {RSF_WINDOW{s3_sync_q}};

  // Head bits, the window's expected cell is present
  always @* begin
    head_d = head_q;
    if (s3_valid) begin
      head_d[s3_win] = s3_head_q;
    end
  end

  rsf_preg #(
      .WIDTH(RSF_NUM_WIN)
  ) u_head (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (head_d),
      .q    (head_q),
      .err  (head_err)
  );

  assign ecc_single = s2_valid & read_single;
  assign err        = (|ctl_err) | read_err | cand_err | ask_err | ask_wait_err | hint_err | head_err | arb_err;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_wpipe = ^{rel_grant_unused, s1_valid};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
