// Source side of the credit protocol, one flow word per VOQ in a table.
// A four-stage pipeline serves one request per cycle: the request is
// registered, the word is read, decoded and registered, the new word is
// computed with forwarding from the three words still on their way into the
// RAM, and then written back with the request lane of the flow. A packet go
// from spr always wins the arbiter, so its answer comes exactly four cycles
// after the request.
module rsf_crd_src (
    clk,
    rst_n,
    lat,
    tv_req,
    run,
    clear,
    csr_class_mode,
    csr_ep_count,
    ing_voq_upd_valid,
    ing_voq_upd_voq,
    ing_voq_upd_cells,
    ing_voq_upd_head_len,
    ing_voq_upd_head_sched,
    ing_voq_upd_head_new,
    ing_voq_upd_next_len,
    ing_voq_nonempty,
    spr_go_valid,
    spr_go_voq,
    crd_go_done,
    crd_go_ok,
    crd_go_seq,
    crd_go_len,
    crd_voq_elig,
    crd_voq_more,
    lane_valid,
    lane_peer,
    lane_bits,
    lane_done,
    unsync_mask,
    tx_rd_en,
    tx_rd_addr,
    tx_rd_data,
    trigger_valid,
    trigger_peer,
    ing_overflow,
    upd_ready,
    parity_err,
    tvec_err,
    ecc1_err,
    ecc2_err
);

  // The shared include files hold constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  `include "rsf_cell.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Flow word
  localparam integer LimitLo = 0;
  localparam integer NextLo = 12;
  localparam integer EpochLo = 24;
  localparam integer SyncedBit = 27;
  localparam integer BacklogLo = 28;
  localparam integer HeadLenLo = 40;
  localparam integer HeadSchedBit = 46;
  localparam integer BusyBit = 47;
  localparam integer NextLenLo = 48;
  localparam integer AheadBit = 54;
  localparam integer WordW = 55;

  // Grant lane: {valid, resync, epoch, limit}
  localparam integer GntW = 2 + RSF_EPOCH_W + RSF_SEQ_W;

  // Request lane: {credit, sync, epoch, backlog, next, end}
  localparam integer ReqW = 2 + RSF_EPOCH_W + 3 * RSF_SEQ_W;

  // VOQ update: {head_new, next_len, head_sched, head_len, cells}
  localparam integer IngW = 2 + 2 * RSF_SIZE_W + RSF_VOQ_CNT_W;
  localparam integer ArgW = IngW;

  localparam [2:0] OpInit = 3'd0;
  localparam [2:0] OpGo = 3'd1;
  localparam [2:0] OpIng = 3'd2;
  localparam [2:0] OpGrant = 3'd3;
  localparam [2:0] OpUnsync = 3'd4;
  localparam [2:0] OpClear = 3'd5;

  // request: {valid, op, index, argument}
  localparam integer ReqStageW = 1 + 3 + RSF_VOQ_W + ArgW;

  input wire clk;
  input wire rst_n;
  input wire lat;
  input wire tv_req;
  input wire run;
  input wire clear;
  input wire [RSF_NUM_CLASSES*RSF_MODE_W-1:0] csr_class_mode;
  input wire [RSF_EPCNT_W-1:0] csr_ep_count;
  input wire ing_voq_upd_valid;
  input wire [RSF_VOQ_W-1:0] ing_voq_upd_voq;
  input wire [RSF_VOQ_CNT_W-1:0] ing_voq_upd_cells;
  input wire [RSF_SIZE_W-1:0] ing_voq_upd_head_len;
  input wire ing_voq_upd_head_sched;
  input wire ing_voq_upd_head_new;
  input wire [RSF_SIZE_W-1:0] ing_voq_upd_next_len;
  input wire [RSF_NUM_VOQ-1:0] ing_voq_nonempty;
  input wire spr_go_valid;
  input wire [RSF_VOQ_W-1:0] spr_go_voq;
  output wire crd_go_done;
  output wire crd_go_ok;
  output wire [RSF_SEQ_W-1:0] crd_go_seq;
  output wire [RSF_SIZE_W-1:0] crd_go_len;
  output wire [RSF_NUM_VOQ-1:0] crd_voq_elig;
  output wire [RSF_NUM_VOQ-1:0] crd_voq_more;
  input wire lane_valid;
  input wire [RSF_EP_W-1:0] lane_peer;
  input wire [RSF_NUM_CLASSES*GntW-1:0] lane_bits;
  output wire lane_done;
  input wire [RSF_NUM_EP-1:0] unsync_mask;
  input wire tx_rd_en;
  input wire [RSF_VOQ_W-1:0] tx_rd_addr;
  output wire [ReqW-1:0] tx_rd_data;
  output wire trigger_valid;
  output wire [RSF_EP_W-1:0] trigger_peer;
  output wire ing_overflow;
  output wire upd_ready;
  output wire parity_err;
  output wire tvec_err;
  output wire ecc1_err;
  output wire ecc2_err;

  // Arbiter
  wire                            scan_active;
  wire                            scan_init;
  wire                            idle_slot;
  wire                            refresh_turn;
  wire [           RSF_VOQ_W-1:0] refresh_idx;
  wire [           ReqStageW-1:0] s0_d;

  // Pipeline
  wire [           ReqStageW-1:0] s2_q;
  wire [                     1:0] ecc_q;

  // Compute
  wire                            s2_valid;
  wire [                     2:0] s2_op;
  wire [           RSF_VOQ_W-1:0] s2_idx;
  wire [                ArgW-1:0] s2_arg;
  wire [               WordW-1:0] s2_cur;
  reg  [               WordW-1:0] s2_new;
  wire [           RSF_SEQ_W-1:0] cur_limit;
  wire [           RSF_SEQ_W-1:0] cur_next;
  wire [         RSF_EPOCH_W-1:0] cur_epoch;
  wire                            cur_synced;
  wire [       RSF_VOQ_CNT_W-1:0] cur_backlog;
  wire [          RSF_SIZE_W-1:0] cur_head_len;
  wire                            cur_head_sched;
  wire                            cur_busy;
  wire [          RSF_SIZE_W-1:0] cur_next_len;
  wire                            cur_ahead;
  wire [          RSF_SIZE_W-1:0] charge_len;
  wire                            chargeable;
  wire [          RSF_SIZE_W-1:0] upd_next_len;
  wire                            pkt_done;
  wire [          RSF_MODE_W-1:0] s2_mode;
  wire                            s2_credit;
  wire                            s2_serve;
  wire [           RSF_SEQ_W-1:0] credit_diff;
  wire                            credit_behind;
  wire                            covers;
  wire [                GntW-1:0] gnt;
  wire                            gnt_valid;
  wire                            gnt_resync;
  wire [         RSF_EPOCH_W-1:0] gnt_epoch;
  wire [           RSF_SEQ_W-1:0] gnt_limit;
  wire                            gnt_epoch_match;
  wire                            gnt_behind;
  wire                            fresh;
  reg                             fresh_n;
  reg                             go_ok;
  reg                             s2_trigger;
  reg                             s2_write;
  wire [         RSF_NUM_VOQ-1:0] fresh_q;
  wire [         RSF_NUM_VOQ-1:0] fresh_d;
  wire [1+RSF_SEQ_W+RSF_SIZE_W:0] go_q;
  wire [1+RSF_SEQ_W+RSF_SIZE_W:0] go_d;

  // Write-back and forwarding, {write, index, word}
  localparam integer HistW = 1 + RSF_VOQ_W + WordW;
  wire [        HistW-1:0] s3_q;
  wire                     s3_valid_q;
  wire [    RSF_VOQ_W-1:0] s3_idx;
  wire [        WordW-1:0] s3_word;
  wire [    RSF_SEQ_W-1:0] s3_limit;
  wire [    RSF_SEQ_W-1:0] s3_next;
  wire [  RSF_EPOCH_W-1:0] s3_epoch;
  wire                     s3_synced;
  wire [RSF_VOQ_CNT_W-1:0] s3_backlog;
  wire [   RSF_SIZE_W-1:0] s3_head_len;
  wire                     s3_head_sched;
  wire                     s3_busy;
  wire [   RSF_SIZE_W-1:0] s3_next_len;
  wire                     s3_ahead;

  wire [              3:0] reg_err;
  wire                     parity_go_err;
  wire [              1:0] tx_ecc_q;
  wire [              2:0] cmp_err;

  // Comparator outputs we do not need at this site
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     unused_credit_equal;
  wire                     unused_gnt_equal;
  wire [    RSF_SEQ_W-1:0] unused_gnt_diff;
  wire [              1:0] unused_tv_done;
  wire                     unused_forget;
  wire [              1:0] unused_ram_double;
  wire                     unused_s3_write;
  /* verilator lint_on UNUSEDSIGNAL */

  // Read only by the testbenches
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    ReqStageW-1:0] s0_q;
  wire [    ReqStageW-1:0] s1_q;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar v;

  // A destination cut off by a smaller endpoint count gets no go, because
  // rsf_ing is flushing its queues one cell at a time and a go would start
  // a packet in the middle.
  wire [RSF_NUM_VOQ-1:0] voq_removed;

  generate
    for (v = 0; v < RSF_NUM_VOQ; v = v + 1) begin : g_removed
      localparam integer Dest = v / RSF_NUM_CLASSES;
      localparam [RSF_EPCNT_W-1:0] DestIndex = Dest[RSF_EPCNT_W-1:0];
      assign voq_removed[v] = DestIndex >= csr_ep_count;
    end
  endgenerate

  rsf_crd_src_arb u_arb (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .lat                   (lat),
      .clear                 (clear),
      .ing_voq_upd_valid     (ing_voq_upd_valid),
      .ing_voq_upd_voq       (ing_voq_upd_voq),
      .ing_voq_upd_cells     (ing_voq_upd_cells),
      .ing_voq_upd_head_len  (ing_voq_upd_head_len),
      .ing_voq_upd_head_sched(ing_voq_upd_head_sched),
      .ing_voq_upd_head_new  (ing_voq_upd_head_new),
      .ing_voq_upd_next_len  (ing_voq_upd_next_len),
      .ing_overflow          (ing_overflow),
      .spr_go_valid          (spr_go_valid),
      .spr_go_voq            (spr_go_voq),
      .lane_valid            (lane_valid),
      .lane_peer             (lane_peer),
      .lane_bits             (lane_bits),
      .lane_done             (lane_done),
      .unsync_mask           (unsync_mask),
      .refresh_turn          (refresh_turn),
      .refresh_idx           (refresh_idx),
      .scan_active           (scan_active),
      .scan_init             (scan_init),
      .idle_slot             (idle_slot),
      .s0_d                  (s0_d),
      .upd_ready             (upd_ready),
      .parity_err            (reg_err[0])
  );


  // flow table
  assign s2_valid = s2_q[ReqStageW-1];
  assign s2_op = s2_q[ReqStageW-2-:3];
  assign s2_idx = s2_q[ArgW+:RSF_VOQ_W];
  assign s2_arg = s2_q[ArgW-1:0];


  rsf_crd_table #(
      .IDX_W (RSF_VOQ_W),
      .ARG_W (ArgW),
      .WORD_W(WordW),
      .LOW_W (WordW),
      .SIDE_W(1)
  ) u_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .lat         (lat),
      .req_d       (s0_d),
      .idle        (idle_slot),
      .init_scan   (scan_active && scan_init),
      .s0_q        (s0_q),
      .s1_q        (s1_q),
      .s2_q        (s2_q),
      .refresh_turn(refresh_turn),
      .refresh_idx (refresh_idx),
      .cur_word    (s2_cur),
      .wr_en       (s2_write),
      .wr_word     (s2_new),
      .side_d      (s2_valid),
      .side_q      (s3_valid_q),
      .s3_q        (s3_q),
      .ram_double  (unused_ram_double),
      .ecc_q       (ecc_q),
      .parity_err  (reg_err[2])
  );

  assign cur_limit = s2_cur[LimitLo+:RSF_SEQ_W];
  assign cur_next = s2_cur[NextLo+:RSF_SEQ_W];
  assign cur_epoch = s2_cur[EpochLo+:RSF_EPOCH_W];
  assign cur_synced = s2_cur[SyncedBit];
  assign cur_backlog = s2_cur[BacklogLo+:RSF_VOQ_CNT_W];
  assign cur_head_len = s2_cur[HeadLenLo+:RSF_SIZE_W];
  assign cur_head_sched = s2_cur[HeadSchedBit];
  assign cur_busy = s2_cur[BusyBit];
  assign cur_next_len = s2_cur[NextLenLo+:RSF_SIZE_W];
  assign cur_ahead = s2_cur[AheadBit];
  assign s2_mode = csr_class_mode[s2_idx[RSF_CLASS_W-1:0]*RSF_MODE_W+:RSF_MODE_W];
  assign s2_credit = (s2_mode == RSF_MODE_GC) || (s2_mode == RSF_MODE_BE);
  assign fresh = fresh_q[s2_idx];

  // A flow keeps its credit service while a credit packet is at its head or
  // in progress, whatever the class's mode is now, so packets queued before
  // a change to scheduled still leave as credit packets.
  assign s2_serve = s2_credit || cur_busy ||
                    ((cur_head_len != {RSF_SIZE_W{1'b0}}) && !cur_head_sched);

  // A busy flow is charged for the packet behind its head, once, as soon as
  // ing has told us its length.
  assign charge_len = cur_busy ? cur_next_len : cur_head_len;
  assign chargeable = cur_busy ? (!cur_ahead && (cur_next_len != {RSF_SIZE_W{1'b0}})) :
                      (fresh && (cur_head_len != {RSF_SIZE_W{1'b0}}) && !cur_head_sched);

  // credit left against the packet to charge
  rsf_seqcmp_chk u_credit_cmp (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (lat),
      .use_valid (s2_valid && (s2_op == OpGo)),
      .a         (cur_limit),
      .b         (cur_next),
      .diff      (credit_diff),
      .a_behind_b(credit_behind),
      .equal     (unused_credit_equal),
      .tv_req    (tv_req),
      .err       (cmp_err[0]),
      .tv_done   (unused_tv_done[0])
  );

  assign covers = !credit_behind &&
                  (credit_diff >= {{(RSF_SEQ_W - RSF_SIZE_W) {1'b0}}, charge_len});

  // grant lane against the limit held
  assign gnt = s2_arg[GntW-1:0];
  assign gnt_valid = gnt[GntW-1];
  assign gnt_resync = gnt[GntW-2];
  assign gnt_epoch = gnt[RSF_SEQ_W+:RSF_EPOCH_W];
  assign gnt_limit = gnt[RSF_SEQ_W-1:0];
  assign gnt_epoch_match = (gnt_epoch == cur_epoch);

  rsf_seqcmp_chk u_grant_cmp (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (lat),
      .use_valid (s2_valid && (s2_op == OpGrant)),
      .a         (gnt_limit),
      .b         (cur_limit),
      .diff      (unused_gnt_diff),
      .a_behind_b(gnt_behind),
      .equal     (unused_gnt_equal),
      .tv_req    (tv_req),
      .err       (cmp_err[1]),
      .tv_done   (unused_tv_done[1])
  );

  // The packet in progress has left once ing reports a new head packet or
  // an empty queue.
  assign pkt_done = cur_busy &&
                    (s2_arg[IngW-1] || (s2_arg[RSF_VOQ_CNT_W+:RSF_SIZE_W] == {RSF_SIZE_W{1'b0}}));
  assign upd_next_len = s2_arg[RSF_VOQ_CNT_W+RSF_SIZE_W+1+:RSF_SIZE_W];

  // new flow word
  always @* begin
    s2_new     = s2_cur;
    fresh_n    = fresh;
    go_ok      = 1'b0;
    s2_trigger = 1'b0;
    s2_write   = s2_valid;
    case (s2_op)
      OpInit: begin
        fresh_n = 1'b0;
      end
      OpGo: begin
        go_ok = run && cur_synced && chargeable && covers && !voq_removed[s2_idx];
        if (go_ok) begin
          s2_new[NextLo+:RSF_SEQ_W] = cur_next + {{(RSF_SEQ_W - RSF_SIZE_W) {1'b0}}, charge_len};
          s2_new[BusyBit] = 1'b1;
          s2_new[AheadBit] = cur_busy;
          fresh_n = 1'b0;
        end
        s2_write = s2_valid && go_ok;
      end
      OpIng: begin
        s2_new[BacklogLo+:RSF_VOQ_CNT_W] = s2_arg[0+:RSF_VOQ_CNT_W];
        s2_new[HeadLenLo+:RSF_SIZE_W] = s2_arg[RSF_VOQ_CNT_W+:RSF_SIZE_W];
        s2_new[HeadSchedBit] = s2_arg[RSF_VOQ_CNT_W+RSF_SIZE_W];
        if (s2_arg[IngW-1] || (upd_next_len != {RSF_SIZE_W{1'b0}})) begin
          s2_new[NextLenLo+:RSF_SIZE_W] = upd_next_len;
        end
        if (s2_arg[IngW-1]) begin
          fresh_n = 1'b1;
        end
        s2_trigger = (cur_backlog == {RSF_VOQ_CNT_W{1'b0}}) &&
                     (s2_arg[0+:RSF_VOQ_CNT_W] != {RSF_VOQ_CNT_W{1'b0}});

        // The new head was charged ahead and is now the packet in progress.
        // A flow that lost its sync moves to its next epoch only after the
        // last packet it has charged, so its sync request reports the final
        // next_seq.
        if (pkt_done && cur_ahead && s2_arg[IngW-1]) begin
          s2_new[AheadBit] = 1'b0;
          fresh_n = 1'b0;
        end else if (pkt_done) begin
          s2_new[BusyBit]  = 1'b0;
          s2_new[AheadBit] = 1'b0;
          if (!cur_synced) begin
            s2_new[EpochLo+:RSF_EPOCH_W] = cur_epoch + 1'b1;
            s2_trigger = 1'b1;
          end
        end
      end
      OpGrant: begin
        // Grants that reach us during the quiet period were sent to our
        // previous life, so we ignore them.
        // A resync that echoes the epoch of an unsynced flow means the
        // window refused that sync, so the flow moves on to a new epoch.
        // While a packet is in progress, grants wait for its end.
        if (run && s2_serve && gnt_valid && gnt_epoch_match) begin
          if (gnt_resync) begin
            s2_new[SyncedBit] = 1'b0;
            s2_new[LimitLo+:RSF_SEQ_W] = cur_next;
            if (!cur_busy) begin
              s2_new[EpochLo+:RSF_EPOCH_W] = cur_epoch + 1'b1;
              s2_trigger = 1'b1;
            end
          end else if (!cur_synced && cur_busy) begin
            s2_new = s2_cur;
          end else if (!cur_synced) begin
            s2_new[SyncedBit] = 1'b1;
            s2_new[LimitLo+:RSF_SEQ_W] = gnt_limit;
          end else if (!gnt_behind) begin
            s2_new[LimitLo+:RSF_SEQ_W] = gnt_limit;
          end
        end
      end
      OpUnsync: begin
        if (cur_synced) begin
          s2_new[SyncedBit] = 1'b0;
          s2_new[LimitLo+:RSF_SEQ_W] = cur_next;
          if (!cur_busy) begin
            s2_new[EpochLo+:RSF_EPOCH_W] = cur_epoch + 1'b1;
            s2_trigger = 1'b1;
          end
        end
      end
      OpClear: begin
        if (cur_synced || cur_busy) begin
          s2_new[SyncedBit] = 1'b0;
          s2_new[EpochLo+:RSF_EPOCH_W] = cur_epoch + 1'b1;
          s2_new[LimitLo+:RSF_SEQ_W] = cur_next;
          s2_new[BusyBit] = 1'b0;
          s2_new[AheadBit] = 1'b0;
        end
      end
      default: begin
      end
    endcase
  end

  generate
    for (v = 0; v < RSF_NUM_VOQ; v = v + 1) begin : g_fresh
      assign fresh_d[v] = (s2_valid && (s2_idx == v[RSF_VOQ_W-1:0])) ? fresh_n : fresh_q[v];
    end
  endgenerate

  rsf_preg #(
      .WIDTH(RSF_NUM_VOQ)
  ) u_fresh (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (fresh_d),
      .q    (fresh_q),
      .err  (reg_err[1])
  );

  // go answer: {done, ok, seq, len}
  assign go_d = {s2_valid && (s2_op == OpGo), go_ok, cur_next, charge_len};

  rsf_preg #(
      .WIDTH(2 + RSF_SEQ_W + RSF_SIZE_W)
  ) u_go (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (go_d),
      .q    (go_q),
      .err  (parity_go_err)
  );


  assign crd_go_done = go_q[1+RSF_SEQ_W+RSF_SIZE_W];
  assign crd_go_ok = go_q[RSF_SEQ_W+RSF_SIZE_W];
  assign crd_go_seq = go_q[RSF_SIZE_W+:RSF_SEQ_W];
  assign crd_go_len = go_q[RSF_SIZE_W-1:0];

  assign unused_s3_write = s3_q[HistW-1];
  assign s3_idx = s3_q[WordW+:RSF_VOQ_W];
  assign s3_word = s3_q[WordW-1:0];

  // flow word as written
  assign s3_limit = s3_word[LimitLo+:RSF_SEQ_W];
  assign s3_next = s3_word[NextLo+:RSF_SEQ_W];
  assign s3_epoch = s3_word[EpochLo+:RSF_EPOCH_W];
  assign s3_synced = s3_word[SyncedBit];
  assign s3_backlog = s3_word[BacklogLo+:RSF_VOQ_CNT_W];
  assign s3_head_len = s3_word[HeadLenLo+:RSF_SIZE_W];
  assign s3_head_sched = s3_word[HeadSchedBit];
  assign s3_busy = s3_word[BusyBit];
  assign s3_next_len = s3_word[NextLenLo+:RSF_SIZE_W];
  assign s3_ahead = s3_word[AheadBit];

  rsf_crd_src_out u_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .lat             (lat),
      .tv_req          (tv_req),
      .run             (run),
      .csr_class_mode  (csr_class_mode),
      .ing_voq_nonempty(ing_voq_nonempty),
      .voq_removed     (voq_removed),
      .fresh_q         (fresh_q),
      .s2_trigger      (s2_valid && s2_trigger),
      .s2_peer         (s2_idx[RSF_VOQ_W-1:RSF_CLASS_W]),
      .s3_valid        (s3_valid_q),
      .s3_idx          (s3_idx),
      .s3_limit        (s3_limit),
      .s3_next         (s3_next),
      .s3_epoch        (s3_epoch),
      .s3_synced       (s3_synced),
      .s3_backlog      (s3_backlog),
      .s3_head_len     (s3_head_len),
      .s3_head_sched   (s3_head_sched),
      .s3_busy         (s3_busy),
      .s3_next_len     (s3_next_len),
      .s3_ahead        (s3_ahead),
      .crd_voq_elig    (crd_voq_elig),
      .crd_voq_more    (crd_voq_more),
      .tx_rd_en        (tx_rd_en),
      .tx_rd_addr      (tx_rd_addr),
      .tx_rd_data      (tx_rd_data),
      .trigger_valid   (trigger_valid),
      .trigger_peer    (trigger_peer),
      .ecc_q           (tx_ecc_q),
      .parity_err      (reg_err[3]),
      .tvec_err        (cmp_err[2])
  );

  assign parity_err = (|reg_err) | parity_go_err;
  assign tvec_err   = |cmp_err;

  assign ecc1_err   = ecc_q[1] || tx_ecc_q[1];
  assign ecc2_err   = ecc_q[0] || tx_ecc_q[0];

endmodule
