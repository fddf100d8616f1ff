// Cut-through egress of scheduled cells at their exact cycle.
// A cell from rsf_rob is staged for one cycle and then either loads its first
// beat into the output register, so the beat is on m_axis in cycle T, or is
// dropped when the host still holds an earlier beat. A small table keeps each
// (source, class) stream's expected sequence, open packet and open time, and
// a scan closes streams that stay open too long or owe an abort beat.
module rsf_rsm_sched (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [ 15:0] csr_sched_timeout,
    input  wire [ 47:0] cal_time,
    input  wire         rob_sched_valid,
    input  wire [  3:0] rob_sched_src,
    input  wire [  1:0] rob_sched_class,
    input  wire [ 11:0] rob_sched_seq,
    input  wire         rob_sched_sop,
    input  wire         rob_sched_eop,
    input  wire [  5:0] rob_sched_size,
    input  wire         rob_sched_uncorr,
    input  wire [511:0] rob_sched_data,
    input  wire         out_ready,
    output wire         beat_valid,
    output wire [127:0] beat_data,
    output wire [ 15:0] beat_keep,
    output wire         beat_last,
    output wire [  3:0] beat_id,
    output wire [  1:0] beat_dest,
    output wire [  2:0] beat_user,
    output wire         evt_gap,
    output wire         evt_no_sop,
    output wire         evt_length,
    output wire         evt_uncorr,
    output wire         evt_bp,
    output wire         evt_pkt_out,
    output wire         chk_parity,
    output wire         chk_tvec,
    input  wire         sm_latent,
    input  wire         sm_tv_req
);

  // Shared constants, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Stream modes
  localparam [1:0] ModeIdle = 2'd0;
  localparam [1:0] ModeOpen = 2'd1;
  localparam [1:0] ModeDiscard = 2'd2;

  // Actions on a staged cell
  localparam [1:0] ActDiscard = 2'd0;
  localparam [1:0] ActDeliver = 2'd1;
  localparam [1:0] ActAbort = 2'd2;

  // Stream word {open time, owed abort, mode, expected seq}
  localparam integer OpenTimeW = RSF_TMO_W;
  localparam integer StreamW = OpenTimeW + 1 + 2 + RSF_SEQ_W;
  localparam integer StreamStoreW = StreamW + 1;
  localparam integer StreamIdxW = RSF_WIN_W;
  localparam integer NumStreams = 1 << StreamIdxW;

  localparam integer BeatW = RSF_AXIS_W;
  localparam integer KeepW = RSF_AXIS_KEEP_W;
  localparam integer BeatIdxW = 2;
  localparam integer BytesW = RSF_SIZE_W + 1;
  localparam [BytesW-1:0] FullCellBytes = RSF_CELL_BYTES[BytesW-1:0];
  localparam [NumStreams-1:0] OneStream = 1;

  // Staged cell {action, stream, sop, eop, size, next word if sent, next word if dropped}
  localparam integer StageW = 2 + StreamIdxW + 2 + RSF_SIZE_W + 2 * StreamW + 4;
  // Active cell {stream, last beat, beat, eop, size}
  localparam integer ActiveW = StreamIdxW + 2 * BeatIdxW + 1 + RSF_SIZE_W;
  localparam integer NumErr = 7;

  wire [       NumErr-1:0] reg_err;
  wire [    OpenTimeW-1:0] now;

  // Stream table
  reg  [ StreamStoreW-1:0] stream_mem_q        [0:NumStreams-1];
  wire [   NumStreams-1:0] stream_known_q;
  wire                     table_we;
  wire [   StreamIdxW-1:0] table_waddr;
  wire [      StreamW-1:0] table_wword;
  wire [   StreamIdxW-1:0] table_raddr;
  wire [ StreamStoreW-1:0] table_rstore;
  wire                     table_known;
  wire [      StreamW-1:0] table_rword;
  wire                     table_bad;
  wire                     table_bad_q;

  // Arriving cell
  wire [   StreamIdxW-1:0] in_stream;
  wire [    OpenTimeW-1:0] in_open_time;
  wire                     in_pend;
  wire [              1:0] in_mode;
  wire [    RSF_SEQ_W-1:0] in_expected;
  wire                     in_open;
  wire                     seq_equal;
  wire [    RSF_SEQ_W-1:0] seq_diff_unused;
  wire                     seq_behind_unused;
  wire                     seq_err;
  wire                     seq_done_unused;
  wire                     in_gap;
  wire [    RSF_SEQ_W-1:0] next_seq;
  reg  [              1:0] in_action;
  reg  [              1:0] mode_sent;
  reg  [              1:0] mode_dropped;
  reg                      pend_dropped;
  reg  [    OpenTimeW-1:0] open_time_next;
  reg  [              3:0] in_evt;
  wire [      StreamW-1:0] word_sent;
  wire [      StreamW-1:0] word_dropped;

  // Stage
  wire                     stage_valid_q;
  wire [       StageW-1:0] stage_q;
  reg  [RSF_CELL_BITS-1:0] stage_data_q;
  wire [              1:0] stage_action;
  wire [   StreamIdxW-1:0] stage_stream;
  wire                     stage_sop;
  wire                     stage_eop;
  wire [   RSF_SIZE_W-1:0] stage_size;
  wire [      StreamW-1:0] stage_word_sent;
  wire [      StreamW-1:0] stage_word_dropped;
  wire [              3:0] stage_evt;
  wire                     stage_wants;
  wire                     stage_go;
  wire                     stage_first;
  wire                     stage_abort;
  wire                     stage_bp;

  // Active cell
  wire                     active_pending;
  wire [      ActiveW-1:0] active_q;
  reg  [      ActiveW-1:0] active_d;
  wire                     active_valid_q;
  reg                      active_valid_d;
  reg  [      3*BeatW-1:0] active_data_q;
  wire [   StreamIdxW-1:0] active_stream;
  wire [     BeatIdxW-1:0] active_last;
  wire [     BeatIdxW-1:0] active_beat;
  wire                     active_eop;
  wire [   RSF_SIZE_W-1:0] active_size;
  wire                     active_go;
  wire [     BeatIdxW-1:0] stage_last;

  // Scan and close
  wire [   StreamIdxW-1:0] scan_ptr_q;
  wire                     scan_read;
  wire                     scan_hit;
  wire                     scan_open;
  wire [     RSF_TS_W-1:0] elapsed_m1;
  wire                     elapsed_err;
  wire                     elapsed_done_unused;
  wire                     close_valid_q;
  wire [   StreamIdxW-1:0] close_stream_q;
  wire                     close_cancel;
  wire                     close_go;
  wire                     close_timeout;
  wire [      StreamW-1:0] close_word;

  // Output beat
  wire [       BytesW-1:0] cell_bytes;
  wire [       BytesW-1:0] cell_bytes_m1;
  wire [        KeepW-1:0] last_keep;
  wire [     BeatIdxW-1:0] out_beat;
  wire                     out_eop;
  wire [     BeatIdxW-1:0] out_last;
  wire [   RSF_SIZE_W-1:0] out_size;
  wire [   StreamIdxW-1:0] out_stream;
  wire                     out_null;
  reg  [        BeatW-1:0] beat_word;

  assign now = cal_time[OpenTimeW-1:0];

  // stream table, words in flops behind one read and one write port
  // Words are not reset, a known bit per stream marks the written ones.
  always @(posedge clk) begin
    if (table_we) begin
      stream_mem_q[table_waddr] <= {(^table_wword) ^ sm_latent, table_wword};
    end
  end

  rsf_preg #(
      .WIDTH(NumStreams)
  ) u_known (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (table_we),
      .d    (stream_known_q | (OneStream << table_waddr)),
      .q    (stream_known_q),
      .err  (reg_err[0])
  );

  assign table_raddr = rob_sched_valid ? in_stream : (close_valid_q ? close_stream_q : scan_ptr_q);
  assign table_rstore = stream_mem_q[table_raddr];
  assign table_known = stream_known_q[table_raddr];
  assign table_rword = table_known ? table_rstore[StreamW-1:0] : {StreamW{1'b0}};
  assign table_bad = table_known & (^table_rstore);

  rsf_preg #(
      .WIDTH(1)
  ) u_table_bad (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (table_bad),
      .q    (table_bad_q),
      .err  (reg_err[1])
  );

  // arriving cell against its stream
  assign in_stream = {rob_sched_src, rob_sched_class};
  assign {in_open_time, in_pend, in_mode, in_expected} = table_rword;
  assign in_open = in_mode == ModeOpen;

  rsf_seqcmp_chk u_seq_cmp (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (sm_latent),
      .use_valid (rob_sched_valid),
      .a         (rob_sched_seq),
      .b         (in_expected),
      .diff      (seq_diff_unused),
      .a_behind_b(seq_behind_unused),
      .equal     (seq_equal),
      .tv_req    (sm_tv_req),
      .err       (seq_err),
      .tv_done   (seq_done_unused)
  );

  assign in_gap   = table_known & ~seq_equal;
  assign next_seq = rob_sched_seq + 1'b1;

  // in_evt is {gap, no SOP, length, uncorrectable}
  always @* begin
    in_action      = ActDiscard;
    mode_sent      = rob_sched_eop ? ModeIdle : ModeDiscard;
    mode_dropped   = rob_sched_eop ? ModeIdle : ModeDiscard;
    pend_dropped   = in_pend;
    open_time_next = in_open_time;
    in_evt         = 4'b0000;
    if (in_pend) begin
      // An abort owed after a backpressure drop goes out in this cell's
      // cycles, ahead of anything else of the stream.
      in_action = ActAbort;
    end else if (rob_sched_uncorr) begin
      in_action    = in_open ? ActAbort : ActDiscard;
      pend_dropped = in_open;
      in_evt[0]    = in_open | rob_sched_sop;
    end else if (in_open && in_gap) begin
      in_action    = ActAbort;
      pend_dropped = 1'b1;
      in_evt[3]    = 1'b1;
    end else if (in_open && rob_sched_sop) begin
      in_action    = ActAbort;
      pend_dropped = 1'b1;
      in_evt[1]    = 1'b1;
    end else if (in_open) begin
      in_action    = ActDeliver;
      mode_sent    = rob_sched_eop ? ModeIdle : ModeOpen;
      pend_dropped = 1'b1;
    end else if (rob_sched_sop) begin
      in_action      = ActDeliver;
      mode_sent      = rob_sched_eop ? ModeIdle : ModeOpen;
      open_time_next = now;
    end else if (in_mode != ModeDiscard) begin
      in_evt[2] = 1'b1;
    end
  end

  assign word_sent    = {open_time_next, 1'b0, mode_sent, next_seq};
  assign word_dropped = {open_time_next, pend_dropped, mode_dropped, next_seq};

  // Stage, one cycle ahead of the first beat. It is zeroed without a valid
  // cell because the idle ROB fields are unknown and would load X into the
  // parity.
  rsf_preg #(
      .WIDTH(1 + StageW)
  ) u_stage (
      .clk(clk),
      .rst_n(rst_n),
      .lat(sm_latent),
      .en(1'b1),
      .d(rob_sched_valid ? {
        1'b1,
        in_action,
        in_stream,
        rob_sched_sop,
        rob_sched_eop,
        rob_sched_size,
        word_sent,
        word_dropped,
        in_evt
      } : {(1 + StageW){1'b0}}),
      .q({stage_valid_q, stage_q}),
      .err(reg_err[2])
  );

  always @(posedge clk) begin
    if (rob_sched_valid) begin
      stage_data_q <= rob_sched_data;
    end
  end

  assign {stage_action, stage_stream, stage_sop, stage_eop, stage_size, stage_word_sent,
          stage_word_dropped, stage_evt} = stage_q;

  // The first beat goes out exactly now or the cell is lost, so an earlier
  // cell still sending or a host holding a beat drops it.
  assign stage_wants = stage_valid_q & (stage_action != ActDiscard);
  assign stage_go = stage_wants & out_ready & ~active_pending;
  assign stage_bp = stage_wants & ~stage_go;
  assign stage_first = stage_go & (stage_action == ActDeliver);
  assign stage_abort = stage_go & (stage_action == ActAbort);

  // active cell, beats after the first
  assign {active_stream, active_last, active_beat, active_eop, active_size} = active_q;
  assign active_pending = active_valid_q;
  assign active_go = active_pending & out_ready;

  assign cell_bytes = (out_eop && out_size != {RSF_SIZE_W{1'b0}}) ? {1'b0, out_size} : FullCellBytes;
  assign cell_bytes_m1 = cell_bytes - 1'b1;
  assign stage_last = cell_bytes_m1[BytesW-2:BytesW-1-BeatIdxW];

  always @* begin
    active_d       = active_q;
    active_valid_d = active_valid_q;
    if (active_go) begin
      active_d[1+RSF_SIZE_W+:BeatIdxW] = active_beat + 1'b1;
      active_valid_d = active_beat != active_last;
    end
    if (stage_first) begin
      active_d = {stage_stream, stage_last, {{(BeatIdxW - 1) {1'b0}}, 1'b1}, stage_eop, stage_size};
      active_valid_d = stage_last != {BeatIdxW{1'b0}};
    end
  end

  rsf_preg #(
      .WIDTH(1 + ActiveW)
  ) u_active (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({active_valid_d, active_d}),
      .q    ({active_valid_q, active_q}),
      .err  (reg_err[3])
  );

  always @(posedge clk) begin
    if (stage_first) begin
      active_data_q <= stage_data_q[RSF_CELL_BITS-1:BeatW];
    end
  end

  // timeout scan, one stream per free cycle
  assign scan_read = ~rob_sched_valid & ~stage_valid_q & ~close_valid_q;
  assign scan_open = scan_read & table_known & (in_mode == ModeOpen);

  rsf_tsadd_chk u_elapsed (
      .clk      (clk),
      .rst_n    (rst_n),
      .lat      (sm_latent),
      .use_valid(scan_open),
      .a        ({{(RSF_TS_W - OpenTimeW) {1'b0}}, now}),
      .b        ({{(RSF_TS_W - OpenTimeW) {1'b0}}, ~in_open_time}),
      .sum      (elapsed_m1),
      .tv_req   (sm_tv_req),
      .err      (elapsed_err),
      .tv_done  (elapsed_done_unused)
  );

  assign scan_hit = scan_read & table_known &
                    (in_pend | (scan_open & (elapsed_m1[OpenTimeW-1:0] >= csr_sched_timeout)));

  rsf_preg #(
      .WIDTH(StreamIdxW)
  ) u_scan_ptr (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   ((scan_read & ~scan_hit) | close_go),
      .d    (scan_ptr_q + 1'b1),
      .q    (scan_ptr_q),
      .err  (reg_err[4])
  );

  // A cell of the stream itself takes over a pending close.
  assign close_cancel = close_valid_q & rob_sched_valid & (in_stream == close_stream_q);
  assign close_go = close_valid_q & ~rob_sched_valid & ~stage_valid_q & ~active_pending & out_ready;
  assign close_timeout = close_go & ~in_pend;
  assign close_word = {in_open_time, 1'b0, in_open ? ModeDiscard : in_mode, in_expected};

  rsf_preg #(
      .WIDTH(1 + StreamIdxW)
  ) u_close (
      .clk(clk),
      .rst_n(rst_n),
      .lat(sm_latent),
      .en(1'b1),
      .d({
        scan_hit | (close_valid_q & ~close_go & ~close_cancel),
        scan_hit ? scan_ptr_q : close_stream_q
      }),
      .q({close_valid_q, close_stream_q}),
      .err(reg_err[5])
  );

  // table writes
  assign table_we = stage_valid_q | close_go;
  assign table_waddr = stage_valid_q ? stage_stream : close_stream_q;
  assign table_wword = stage_valid_q ? (stage_bp ? stage_word_dropped : stage_word_sent) : close_word;

  // beat to the output register
  assign out_null = stage_abort | close_go;
  assign out_beat = stage_first ? {BeatIdxW{1'b0}} : active_beat;
  assign out_last = stage_first ? stage_last : active_last;
  assign out_eop = stage_first ? stage_eop : active_eop;
  assign out_size = stage_first ? stage_size : active_size;
  assign out_stream = close_go ? close_stream_q : (stage_go ? stage_stream : active_stream);
  assign last_keep = (cell_bytes[3:0] == 4'd0) ? {KeepW{1'b1}} :
                     (({{(KeepW - 1) {1'b0}}, 1'b1} << cell_bytes[3:0]) - 1'b1);

  assign beat_valid = stage_go | active_go | close_go;
  always @* begin
    case (out_beat)
      2'd1: beat_word = active_data_q[BeatW-1:0];
      2'd2: beat_word = active_data_q[2*BeatW-1:BeatW];
      2'd3: beat_word = active_data_q[3*BeatW-1:2*BeatW];
      default: beat_word = stage_data_q[BeatW-1:0];
    endcase
  end

  assign beat_data = out_null ? {BeatW{1'b0}} : beat_word;
  assign beat_keep = out_null ? {KeepW{1'b0}} :
                     (out_eop && out_beat == out_last) ? last_keep : {KeepW{1'b1}};
  assign beat_last = out_null | (out_eop & (out_beat == out_last));
  assign beat_id = out_stream[StreamIdxW-1:RSF_CLASS_W];
  assign beat_dest = out_stream[RSF_CLASS_W-1:0];
  assign beat_user = {out_null, out_stream[RSF_CLASS_W-1:0]};

  // events and checkers
  assign {evt_gap, evt_no_sop, evt_length, evt_uncorr} =
      (stage_evt & {4{stage_valid_q}}) | {close_timeout, 3'b000};
  assign evt_bp = stage_bp;
  assign evt_pkt_out = stage_first & stage_eop;

  assign reg_err[6] = table_bad_q;
  assign chk_parity = |reg_err;
  assign chk_tvec = seq_err | elapsed_err;

  // The checked primitives report their own test done, and only part of
  // the comparator and the elapsed sum is used here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bits = ^{
    seq_diff_unused,
    seq_behind_unused,
    seq_done_unused,
    elapsed_done_unused,
    elapsed_m1[RSF_TS_W-1:OpenTimeW],
    cell_bytes_m1[BytesW-1],
    cell_bytes_m1[BytesW-2-BeatIdxW:0],
    cal_time[RSF_TIME_W-1:OpenTimeW],
    stage_sop
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
