// Stage 2 of the resequencer's window pipeline.
// The window word read in stage 1 (with the newer writes forwarded into it)
// is checked against the request, and the new word and the request's
// results are worked out for stage 3. Arrivals are checked against the
// window, releases take the head cell, scans look for a gap and skip it on
// timeout, and skips come back from the plane-order question.
module rsf_rob_wnext (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         lat,
    input  wire         tv_req,
    input  wire [ 15:0] csr_gap_timeout,
    input  wire [ 15:0] now_q,
    input  wire [169:0] st,
    input  wire [ 23:0] cp,
    input  wire         syn,
    input  wire         s2_valid,
    input  wire [  2:0] s2_kind,
    input  wire [  5:0] s2_win,
    input  wire [ 11:0] s2_seq,
    input  wire [  2:0] s2_epoch_arg,
    input  wire [ 23:0] s2_ts,
    input  wire         block_q,
    input  wire         hold_valid,
    input  wire [  5:0] hold_win,
    input  wire         w_pending,
    input  wire [  5:0] w_win,
    input  wire [  5:0] w_offset,
    input  wire         s3_accept,
    input  wire [  5:0] s3_win,
    input  wire [  5:0] s3_offset,
    input  wire         alloc_any,
    input  wire         hint_valid_q,
    output wire [ 63:0] row,
    output wire [ 11:0] exp_q,
    output wire         ask_valid,
    output wire [ 23:0] ask_ts,
    output wire         hint_again,
    output reg  [169:0] new_st,
    output wire [  2:0] epoch_n,
    output reg  [ 11:0] freed_n,
    output reg  [ 11:0] out_seq,
    output wire         head_n,
    output reg  [  3:0] arr_result,
    output reg          release_cell,
    output reg          skip,
    output reg          skip_plane,
    output reg          free_out,
    output reg          drain_dec,
    output reg  [  9:0] drain_add,
    output wire         tv_err
);

  // Shared constants, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // request kinds
  localparam [2:0] KindFree = 3'd1;
  localparam [2:0] KindSync = 3'd2;
  localparam [2:0] KindArr = 3'd3;
  localparam [2:0] KindRel = 3'd4;
  localparam [2:0] KindScan = 3'd5;
  localparam [2:0] KindSkip = 3'd6;

  // arrival results {accept, unsynced, window, duplicate}, none is a retry
  localparam integer ResAccept = 3;
  localparam integer ResUnsynced = 2;
  localparam integer ResWindow = 1;
  localparam integer ResDup = 0;

  // state word
  localparam integer ExpLo = 0;
  localparam integer FreedLo = 12;
  localparam integer EpochLo = 24;
  localparam integer HeldLo = 27;
  localparam integer HeldW = 7;
  localparam integer Waiting = 34;
  localparam integer SinceLo = 35;
  localparam integer SinceW = 16;
  localparam integer BminValid = 51;
  localparam integer BminOffLo = 52;
  localparam integer BminTsLo = 58;
  localparam integer BmaxTsLo = 82;
  localparam integer RowLo = 106;

  // credit copy word {src_next, limit}
  localparam integer CopyW = 24;

  localparam integer OffsetW = 6;
  localparam [RSF_SEQ_W-1:0] WindowSize = RSF_WINDOW[RSF_SEQ_W-1:0];
  localparam [HeldW-1:0] OneHeld = 1;

  wire [  RSF_SEQ_W-1:0] freed_q;
  wire [            2:0] epoch_q;
  wire [      HeldW-1:0] held_q;
  wire                   waiting_q;
  wire [     SinceW-1:0] since_q;
  wire                   bmin_valid_q;
  wire [    OffsetW-1:0] bmin_off_q;
  wire [           23:0] bmin_ts_q;
  wire [           23:0] bmax_ts_q;
  wire [  RSF_SEQ_W-1:0] limit_q;
  wire [  RSF_SEQ_W-1:0] src_next_q;
  wire                   head_bit;
  wire [  RSF_SEQ_W-1:0] seq_exp_diff;
  wire [  RSF_SEQ_W-1:0] limit_exp_diff;
  wire [  RSF_SEQ_W-1:0] seq_freed_diff;
  wire [  RSF_SEQ_W-1:0] src_diff;
  wire                   src_behind;
  wire                   src_equal;
  wire                   in_range;
  wire                   rel_block;
  wire [           23:0] stamp_diff;
  wire                   stamp_newer;
  wire [ RSF_WINDOW-1:0] ahead;
  wire [ RSF_WINDOW-1:0] pick;
  wire [    OffsetW-1:0] pick_idx;
  wire [    OffsetW-1:0] gap_dist;
  wire [    OffsetW-1:0] new_off;
  wire [    OffsetW-1:0] bmin_dist;
  wire [     SinceW-1:0] elapsed;
  wire                   gap_cells;
  wire                   gap_source;
  wire                   gap;
  wire                   timed_out;
  wire                   skip_hold;
  wire [  RSF_SEQ_W-1:0] skip_count;
  reg  [ RSF_WINDOW-1:0] new_row;
  reg  [  RSF_SEQ_W-1:0] exp_n;
  reg  [      HeldW-1:0] held_n;
  reg  [ RSF_WINDOW-1:0] bit_seq;
  reg  [ RSF_WINDOW-1:0] bit_exp;
  wire [            3:0] cmp_err;
  wire [            3:0] cmp_done_unused;
  wire [4*RSF_SEQ_W-1:0] cmp_a;
  wire [4*RSF_SEQ_W-1:0] cmp_b;
  wire [            3:0] cmp_use;
  wire [4*RSF_SEQ_W-1:0] cmp_diff;
  wire [            3:0] cmp_behind;
  wire [            3:0] cmp_equal;

  assign row          = st[RowLo+:RSF_WINDOW];
  assign exp_q        = st[ExpLo+:RSF_SEQ_W];
  assign freed_q      = st[FreedLo+:RSF_SEQ_W];
  assign epoch_q      = st[EpochLo+:3];
  assign held_q       = st[HeldLo+:HeldW];
  assign waiting_q    = st[Waiting];
  assign since_q      = st[SinceLo+:SinceW];
  assign bmin_valid_q = st[BminValid];
  assign bmin_off_q   = st[BminOffLo+:OffsetW];
  assign bmin_ts_q    = st[BminTsLo+:24];
  assign bmax_ts_q    = st[BmaxTsLo+:24];
  assign limit_q      = cp[RSF_SEQ_W-1:0];
  assign src_next_q   = cp[CopyW-1:RSF_SEQ_W];
  assign head_bit     = row[exp_q[OffsetW-1:0]];

  // Acceptance, expected <= seq < limit and seq - freed < 64, and the
  // source's next_seq against expected for a scan. Compare k works out
  // a - b of {source, seq - freed, limit - expected, seq - expected}.
  assign cmp_a        = {src_next_q, s2_seq, limit_q, s2_seq};
  assign cmp_b        = {exp_q, freed_q, exp_q, exp_q};
  assign cmp_use      = {s2_valid && s2_kind == KindScan, {3{s2_valid && s2_kind == KindArr}}};

  genvar k;
  generate
    for (k = 0; k < 4; k = k + 1) begin : g_cmp
      rsf_seqcmp_chk u_cmp (
          .clk       (clk),
          .rst_n     (rst_n),
          .lat       (lat),
          .use_valid (cmp_use[k]),
          .a         (cmp_a[k*RSF_SEQ_W+:RSF_SEQ_W]),
          .b         (cmp_b[k*RSF_SEQ_W+:RSF_SEQ_W]),
          .diff      (cmp_diff[k*RSF_SEQ_W+:RSF_SEQ_W]),
          .a_behind_b(cmp_behind[k]),
          .equal     (cmp_equal[k]),
          .tv_req    (tv_req),
          .err       (cmp_err[k]),
          .tv_done   (cmp_done_unused[k])
      );
    end
  endgenerate

  assign seq_exp_diff = cmp_diff[0+:RSF_SEQ_W];
  assign limit_exp_diff = cmp_diff[RSF_SEQ_W+:RSF_SEQ_W];
  assign seq_freed_diff = cmp_diff[2*RSF_SEQ_W+:RSF_SEQ_W];
  assign src_diff = cmp_diff[3*RSF_SEQ_W+:RSF_SEQ_W];
  assign src_behind = cmp_behind[3];
  assign src_equal = cmp_equal[3];

  assign in_range = (seq_exp_diff < limit_exp_diff) && (seq_freed_diff < WindowSize);

  // A release waits while the head cell's memory write is still open
  assign rel_block = (w_pending && w_win == s2_win && w_offset == exp_q[OffsetW-1:0]) ||
                     (s3_accept && s3_win == s2_win && s3_offset == exp_q[OffsetW-1:0]);

  assign stamp_diff = s2_ts - bmax_ts_q;
  assign stamp_newer = ~stamp_diff[23] & (|stamp_diff);
  assign new_off = s2_seq[OffsetW-1:0] - exp_q[OffsetW-1:0];
  assign bmin_dist = bmin_off_q - exp_q[OffsetW-1:0];

  // Gap, with a later cell present or the source's next_seq ahead
  assign gap_cells = (held_q != {HeldW{1'b0}}) && !head_bit;
  assign gap_source = (held_q == {HeldW{1'b0}}) && syn && !src_behind && !src_equal;
  assign gap = !block_q && (gap_cells || gap_source);
  assign elapsed = now_q - since_q;
  assign timed_out = waiting_q && (elapsed >= csr_gap_timeout);

  // A cell of this window already taken in may fill the gap, so it is not skipped
  assign skip_hold = hold_valid && hold_win == s2_win;

  // The plane-order question is asked one cycle after the scan step, and a
  // lost gap comes back as a skip request, which keeps the stamp compares
  // out of the stage 2 path.
  assign ask_valid = s2_valid && s2_kind == KindScan && gap && gap_cells && !skip_hold;
  assign ask_ts = bmin_valid_q ? bmin_ts_q : bmax_ts_q;

  // A skip that finds a cell of its window in the input stage is asked for
  // again, because that cell is decided first and the next scan step of the
  // window may be a few hundred cycles away
  assign hint_again = s2_valid && s2_kind == KindSkip && gap && gap_cells && skip_hold &&
                      exp_q == s2_seq && !hint_valid_q;

  // Skip to the next present cell, or to the source's next_seq
  assign ahead = row & ({RSF_WINDOW{1'b1}} << exp_q[OffsetW-1:0]);
  assign pick = (|ahead) ? ahead : row;

  rsf_rob_lowest u_pick (
      .bits (pick),
      .index(pick_idx)
  );

  assign gap_dist = pick_idx - exp_q[OffsetW-1:0];
  assign skip_count  = gap_cells ? {{(RSF_SEQ_W - OffsetW) {1'b0}}, gap_dist} :
                       (src_diff > WindowSize) ? WindowSize : src_diff;

  always @* begin
    new_st       = st;
    new_row      = row;
    arr_result   = 4'd0;
    release_cell = 1'b0;
    skip         = 1'b0;
    skip_plane   = 1'b0;
    free_out     = 1'b0;
    drain_dec    = 1'b0;
    drain_add    = 10'd0;
    out_seq      = s2_seq;
    exp_n        = exp_q;
    freed_n      = freed_q;
    held_n       = held_q;
    bit_seq      = {{(RSF_WINDOW - 1) {1'b0}}, 1'b1} << s2_seq[OffsetW-1:0];
    bit_exp      = {{(RSF_WINDOW - 1) {1'b0}}, 1'b1} << exp_q[OffsetW-1:0];

    case (s2_kind)
      KindArr: begin
        if (!syn) begin
          arr_result[ResUnsynced] = 1'b1;
        end else if (!in_range) begin
          arr_result[ResWindow] = 1'b1;
        end else if (row[s2_seq[OffsetW-1:0]]) begin
          arr_result[ResDup] = 1'b1;
        end else if (alloc_any) begin
          arr_result[ResAccept] = 1'b1;
          new_row = row | bit_seq;
          held_n = held_q + OneHeld;
          if (!bmin_valid_q || new_off < bmin_dist) begin
            new_st[BminValid] = 1'b1;
            new_st[BminOffLo+:OffsetW] = s2_seq[OffsetW-1:0];
            new_st[BminTsLo+:24] = s2_ts;
          end
          if (held_q == {HeldW{1'b0}} || stamp_newer) begin
            new_st[BmaxTsLo+:24] = s2_ts;
          end
        end
      end
      KindRel: begin
        out_seq = exp_q;
        if (head_bit && !rel_block && !block_q) begin
          release_cell = 1'b1;
          new_row = row & ~bit_exp;
          exp_n = exp_q + 1'b1;
          held_n = held_q - OneHeld;
          new_st[Waiting] = 1'b0;
          if (bmin_off_q == exp_q[OffsetW-1:0]) begin
            new_st[BminValid] = 1'b0;
          end
        end
      end
      KindFree: begin
        if (s2_epoch_arg == epoch_q) begin
          free_out = 1'b1;
          freed_n  = freed_q + 1'b1;
        end else begin
          drain_dec = 1'b1;
        end
      end
      KindSync: begin
        drain_add = {3'd0, held_q} + {3'd0, exp_q[HeldW-1:0] - freed_q[HeldW-1:0]};
        new_row = {RSF_WINDOW{1'b0}};
        exp_n = s2_seq;
        freed_n = s2_seq;
        held_n = {HeldW{1'b0}};
        new_st[EpochLo+:3] = s2_epoch_arg;
        new_st[Waiting] = 1'b0;
        new_st[BminValid] = 1'b0;
      end
      KindScan: begin
        if (!gap) begin
          new_st[Waiting] = 1'b0;
        end else begin
          if (!waiting_q) begin
            new_st[Waiting] = 1'b1;
            new_st[SinceLo+:SinceW] = now_q;
          end
          skip = timed_out && !skip_hold;
        end
      end
      KindSkip: begin
        skip_plane = gap && gap_cells && !skip_hold && exp_q == s2_seq;
        skip = skip_plane;
      end
      default: begin
      end
    endcase

    // a skip by timeout or by plane order
    if (skip) begin
      free_out = 1'b1;
      out_seq = skip_count;
      exp_n = exp_q + skip_count;
      freed_n = freed_q + skip_count;
      new_st[Waiting] = 1'b0;
    end

    new_st[ExpLo+:RSF_SEQ_W]   = exp_n;
    new_st[FreedLo+:RSF_SEQ_W] = freed_n;
    new_st[HeldLo+:HeldW]      = held_n;
    new_st[RowLo+:RSF_WINDOW]  = new_row;
  end

  assign epoch_n = new_st[EpochLo+:3];
  assign head_n  = new_row[exp_n[OffsetW-1:0]];
  assign tv_err  = |cmp_err;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_wnext = ^{cmp_done_unused, cmp_behind[2:0], cmp_equal[2:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
