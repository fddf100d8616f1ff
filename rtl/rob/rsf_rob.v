// Resequencer for the credit classes.
// An arriving cell is checked against its window and written to the cell
// memory, with its metadata, while the reorder table maps (window, seq mod
// 64) to its address. A window whose expected cell is present releases it to
// rsf_rsm in order, a window stuck on a gap past the timeout skips ahead, and
// a sync from rsf_crd flushes what the window holds.
module rsf_rob (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         csr_enable,
    input  wire [ 15:0] csr_gap_timeout,
    input  wire [  8:0] csr_sched_part,
    input  wire [ 12:0] csr_delay,
    input  wire [ 47:0] cal_time,
    input  wire         cal_locked,
    input  wire         spr_rx_valid,
    input  wire [  1:0] spr_rx_plane,
    input  wire [ 63:0] spr_rx_hdr,
    input  wire [511:0] spr_rx_data,
    output wire         rob_rx_ready,
    input  wire [767:0] crd_win_limit,
    input  wire [ 63:0] crd_win_synced,
    input  wire [767:0] crd_win_src_next,
    input  wire         crd_win_sync_valid,
    input  wire [  5:0] crd_win_sync_win,
    input  wire [ 11:0] crd_win_sync_seq,
    output wire [767:0] rob_win_freed,
    output wire         rob_rel_valid,
    output wire [  5:0] rob_rel_win,
    output wire [  8:0] rob_rel_addr,
    output wire         rob_rel_sop,
    output wire         rob_rel_eop,
    output wire [  5:0] rob_rel_size,
    output wire         rob_rel_null,
    output wire         rob_rel_sched,
    output wire         rob_rel_flush,
    input  wire         rsm_rel_ready,
    input  wire         rsm_rd_valid,
    input  wire [  8:0] rsm_rd_addr,
    output wire         rob_rd_ready,
    output wire         rob_rd_valid,
    output wire [511:0] rob_rd_data,
    output wire         rob_rd_uncorr,
    input  wire         rsm_free_valid,
    input  wire [  8:0] rsm_free_addr,
    input  wire [  5:0] rsm_free_win,
    output wire [ 10:0] rob_drop_evt,
    output wire         rob_ecc_corr_evt,
    output wire [  6:0] rob_chk,
    input  wire         sm_kill,
    input  wire         sm_latent,
    input  wire         sm_tv_req
);

  // Shared constants, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  `include "rsf_cell.vh"
  `include "rsf_drop.vh"
  `include "rsf_fsm_codes.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer OffsetW = 6;
  localparam integer SkipW = 7;
  localparam [RSF_ROB_AW-1:0] OneSkip = 1;
  localparam integer WaitW = 11;
  localparam integer WaitShift = 6;
  localparam integer ScanW = RSF_WIN_W + 1;
  localparam integer CheckW = RSF_ECC_LANES * 8;
  localparam integer SecdedW = 64;
  localparam integer SecdedCheckW = 8;
  localparam integer OrderW = 16;
  localparam integer DescDepth = 4;
  localparam integer DescCntW = 3;
  localparam integer NumCmp = 5;
  localparam [WaitW-1:0] WaitRound = (1 << WaitShift) - 1;
  localparam [RSF_SEQ_W-1:0] WindowSize = RSF_WINDOW[RSF_SEQ_W-1:0];
  localparam [DescCntW-1:0] DescLimit = DescDepth[DescCntW-1:0];

  // Metadata word, a shortened (64,56) code of the (72,64) SECDED
  localparam integer MetaDataW = 56;
  localparam integer MetaSeqLo = 0;
  localparam integer MetaWinLo = 12;
  localparam integer MetaSop = 18;
  localparam integer MetaEop = 19;
  localparam integer MetaSizeLo = 20;
  localparam integer MetaSched = 26;
  localparam integer MetaRelLo = 27;
  localparam integer MetaRelW = 20;
  localparam integer MetaNextLo = 47;

  // Release descriptor {win, addr, sop, eop, size, null, sched, flush}
  localparam integer DescW = RSF_WIN_W + RSF_ROB_AW + RSF_SIZE_W + 5;

  // Input stage
  wire                              s1_valid_q;
  wire                              s1_valid_d;
  reg  [          RSF_HDR_BITS-1:0] s1_hdr_q;
  reg  [         RSF_CELL_BITS-1:0] s1_data_q;
  wire                              rx_take;
  wire [             RSF_WIN_W-1:0] s1_win;
  wire [             RSF_SEQ_W-1:0] s1_seq;
  wire [             RSF_SEQ_W-1:0] s1_expected;
  wire [             RSF_SEQ_W-1:0] s1_freed;
  wire [             RSF_SEQ_W-1:0] s1_limit;
  wire [            RSF_WINDOW-1:0] s1_row;
  wire                              s1_synced;
  wire                              s1_pend;
  wire                              s1_check;
  wire                              s1_stuck_q;
  wire                              s1_stuck_err;
  wire                              s1_sched;
  wire [             RSF_SEQ_W-1:0] seq_expected_diff;
  wire [             RSF_SEQ_W-1:0] limit_expected_diff;
  wire [             RSF_SEQ_W-1:0] seq_freed_diff;
  wire                              s1_in_range;
  wire                              s1_dup;
  wire                              s1_drop_sched;
  wire                              s1_drop_unsynced;
  wire                              s1_drop_window;
  wire                              s1_drop_dup;
  wire                              s1_accept;
  wire                              s1_write_go;
  wire                              s1_done;
  wire                              s1_wait_q;
  wire                              s1_wait_err;

  // Window state
  wire [ RSF_NUM_WIN*RSF_SEQ_W-1:0] expected_bus;
  wire [ RSF_NUM_WIN*RSF_SEQ_W-1:0] freed_bus;
  wire [RSF_NUM_WIN*RSF_WINDOW-1:0] present_bus;
  wire [     RSF_NUM_WIN*WaitW-1:0] wait_bus;
  wire [           RSF_NUM_WIN-1:0] win_err;
  wire [           RSF_NUM_WIN-1:0] release_req;
  wire [           RSF_NUM_WIN-1:0] flush_pend_q;
  reg  [           RSF_NUM_WIN-1:0] flush_pend_d;

  // Free map
  wire [            RSF_ROB_AW-1:0] alloc_addr;
  wire                              alloc_any;
  wire                              double_free;
  wire                              free_err;

  // Release pipeline
  wire                              release_any;
  wire                              release_go;
  wire [             RSF_WIN_W-1:0] release_win;
  wire [             RSF_SEQ_W-1:0] release_expected;
  wire                              arb_err;
  wire                              r1_valid_q;
  reg  [             RSF_WIN_W-1:0] r1_win_q;
  reg  [             RSF_SEQ_W-1:0] r1_seq_q;
  wire                              r2_valid_q;
  reg  [             RSF_WIN_W-1:0] r2_win_q;
  reg  [             RSF_SEQ_W-1:0] r2_seq_q;
  reg  [            RSF_ROB_AW-1:0] r2_addr_q;
  reg                               r2_order_ok_q;
  wire                              r1_order_ok;
  wire [             MetaDataW-1:0] meta_wdata;
  wire [          SecdedCheckW-1:0] meta_wcheck;
  wire [               SecdedW-1:0] meta_rdata;
  wire [               SecdedW-1:0] meta_fixed;
  wire                              meta_single;
  wire                              meta_double;
  wire                              meta_bad;
  wire                              release_equal;
  wire                              r2_match;
  wire                              r2_ok;

  // Gap scanner
  wire [                 ScanW-1:0] scan_q;
  wire [                 ScanW-1:0] scan_d;
  wire                              scan_active;
  wire [             RSF_WIN_W-1:0] scan_win;
  wire [             RSF_SEQ_W-1:0] scan_expected;
  wire [            RSF_WINDOW-1:0] scan_row;
  wire [                 WaitW-1:0] scan_wait;
  wire [             RSF_SEQ_W-1:0] source_diff;
  wire                              source_behind;
  wire                              source_equal;
  wire                              scan_head;
  wire                              scan_any;
  wire                              waiting;
  wire [                 WaitW-1:0] wait_limit;
  wire [               RSF_TMO_W:0] wait_round;
  wire                              skip_go;
  wire [            RSF_WINDOW-1:0] scan_ahead;
  wire [            RSF_WINDOW-1:0] scan_pick;
  wire [               OffsetW-1:0] scan_pick_idx;
  wire [               OffsetW-1:0] skip_dist;
  wire [             RSF_SEQ_W-1:0] skip_count;

  // Flush engine
  wire [             RSF_FSM_W-1:0] flush_state_q;
  reg  [             RSF_FSM_W-1:0] flush_state_d;
  wire [             RSF_WIN_W-1:0] flush_win_q;
  wire [             RSF_WIN_W-1:0] flush_pick;
  wire [            RSF_WINDOW-1:0] flush_row;
  wire [               OffsetW-1:0] flush_bit;
  reg                               flush_idle;
  reg                               flush_start;
  reg                               flush_issue;
  reg                               flush_done;
  reg                               flush_fsm_err;
  wire                              flush_read_q;
  wire                              win_flush_err;
  wire                              flush_read_err;

  // Descriptor queue
  reg  [                 DescW-1:0] desc_wdata;
  wire [                 DescW-1:0] desc_rdata;
  wire                              desc_push;
  wire                              desc_pop;
  wire                              skip_credit;
  wire                              desc_full;
  wire                              desc_empty;
  wire [              DescCntW-1:0] desc_count;
  wire                              desc_err;
  wire [              DescCntW-1:0] desc_committed;

  // Cell memory
  wire                              rd_take;
  wire                              rd_s1_q;
  wire                              rd_s2_q;
  wire [                CheckW-1:0] cell_check;
  wire [     RSF_CELL_ECC_BITS-1:0] cell_rdata;
  reg  [     RSF_CELL_ECC_BITS-1:0] cell_raw_q;
  wire                              cell_single;
  wire                              cell_double;

  // Order table
  wire                              order_en;
  wire [        RSF_REORDER_AW-1:0] order_addr;
  wire [                OrderW-1:0] order_wdata;
  wire [                OrderW-1:0] order_rdata;

  wire [                NumCmp-1:0] cmp_err;
  wire [                NumCmp-2:0] cmp_behind_unused;
  wire [                NumCmp-3:0] cmp_equal_unused;
  wire [                NumCmp-1:0] cmp_done_unused;
  wire [             RSF_SEQ_W-1:0] release_diff_unused;
  wire [           RSF_NUM_WIN-1:0] release_grant_unused;
  wire [                       5:0] ctl_err;

  function automatic [OffsetW-1:0] lowest_index;
    input [RSF_WINDOW-1:0] bits;
    reg     [RSF_WINDOW-1:0] one_hot;
    integer                  k;
    begin
      one_hot      = bits & (~bits + 1'b1);
      lowest_index = {OffsetW{1'b0}};
      for (k = 0; k < RSF_WINDOW; k = k + 1) begin
        lowest_index = lowest_index | ({OffsetW{one_hot[k]}} & k[OffsetW-1:0]);
      end
    end
  endfunction

  // Input stage
  assign rx_take      = spr_rx_valid & rob_rx_ready;
  assign rob_rx_ready = csr_enable & (~s1_valid_q | s1_done);
  assign s1_valid_d   = rx_take | (s1_valid_q & ~s1_done);

  always @(posedge clk) begin
    if (rx_take) begin
      s1_hdr_q  <= spr_rx_hdr;
      s1_data_q <= spr_rx_data;
    end
  end

  assign s1_win      = s1_hdr_q[RSF_HDR_SRC_HI:RSF_HDR_CLASS_LO];
  assign s1_seq      = s1_hdr_q[RSF_HDR_SEQ_HI:RSF_HDR_SEQ_LO];
  assign s1_sched    = s1_hdr_q[RSF_HDR_KIND_HI:RSF_HDR_KIND_LO] == RSF_KIND_SCHED;
  assign s1_expected = expected_bus[s1_win*RSF_SEQ_W+:RSF_SEQ_W];
  assign s1_freed    = freed_bus[s1_win*RSF_SEQ_W+:RSF_SEQ_W];
  assign s1_limit    = crd_win_limit[s1_win*RSF_SEQ_W+:RSF_SEQ_W];
  assign s1_row      = present_bus[s1_win*RSF_WINDOW+:RSF_WINDOW];
  assign s1_synced   = crd_win_synced[s1_win];
  assign s1_pend     = flush_pend_q[s1_win];

  // Acceptance, expected <= seq < limit and seq - freed < 64
  rsf_seqcmp_chk u_cmp_seq_expected (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (sm_latent),
      .use_valid (s1_valid_q),
      .a         (s1_seq),
      .b         (s1_expected),
      .diff      (seq_expected_diff),
      .a_behind_b(cmp_behind_unused[0]),
      .equal     (cmp_equal_unused[0]),
      .tv_req    (sm_tv_req),
      .err       (cmp_err[0]),
      .tv_done   (cmp_done_unused[0])
  );

  rsf_seqcmp_chk u_cmp_limit_expected (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (sm_latent),
      .use_valid (s1_valid_q),
      .a         (s1_limit),
      .b         (s1_expected),
      .diff      (limit_expected_diff),
      .a_behind_b(cmp_behind_unused[1]),
      .equal     (cmp_equal_unused[1]),
      .tv_req    (sm_tv_req),
      .err       (cmp_err[1]),
      .tv_done   (cmp_done_unused[1])
  );

  rsf_seqcmp_chk u_cmp_seq_freed (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (sm_latent),
      .use_valid (s1_valid_q),
      .a         (s1_seq),
      .b         (s1_freed),
      .diff      (seq_freed_diff),
      .a_behind_b(cmp_behind_unused[2]),
      .equal     (cmp_equal_unused[2]),
      .tv_req    (sm_tv_req),
      .err       (cmp_err[2]),
      .tv_done   (cmp_done_unused[2])
  );

  assign s1_in_range = (seq_expected_diff < limit_expected_diff) && (seq_freed_diff < WindowSize);
  assign s1_dup = s1_row[s1_seq[OffsetW-1:0]];
  // A cell of a window that is being flushed waits, because the presence
  // bits still belong to the cells before the sync.
  assign s1_check = s1_valid_q & ~s1_pend;
  assign s1_drop_sched = s1_check & s1_sched;
  assign s1_drop_unsynced = s1_check & ~s1_sched & ~s1_synced;
  assign s1_drop_window = s1_check & ~s1_sched & s1_synced & ~s1_in_range;
  assign s1_drop_dup = s1_check & ~s1_sched & s1_synced & s1_in_range & s1_dup;
  assign s1_accept = s1_check & ~s1_sched & s1_synced & s1_in_range & ~s1_dup;

  // An accepted cell also waits while its window is skipped, while the
  // memory ports serve a read or a release, or while no address is free.
  assign s1_write_go = s1_accept & alloc_any & ~r1_valid_q & ~rd_take & ~release_go &
                       ~(skip_go & (scan_win == s1_win));
  assign s1_done = s1_drop_sched | s1_drop_unsynced | s1_drop_window | s1_drop_dup | s1_write_go;

  rsf_preg #(
      .WIDTH(1)
  ) u_s1_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (s1_valid_d),
      .q    (s1_valid_q),
      .err  (ctl_err[0])
  );

  rsf_preg #(
      .WIDTH(1)
  ) u_s1_stuck (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (s1_valid_q & ~s1_done & (s1_pend | ~alloc_any)),
      .q    (s1_stuck_q),
      .err  (s1_stuck_err)
  );

  rsf_preg #(
      .WIDTH(1)
  ) u_s1_wait (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (s1_valid_q & ~s1_done),
      .q    (s1_wait_q),
      .err  (s1_wait_err)
  );

  // Cell memory
  rsf_secded_enc_w #(
      .LANES(RSF_ECC_LANES)
  ) u_cell_enc (
      .data (s1_data_q),
      .lat  (sm_latent),
      .check(cell_check)
  );

  // Reads from rsf_rsm wait while a new cell sits in the input stage, so the
  // port decision never depends on the acceptance checks. A cell that has
  // already waited a cycle lets reads pass, because the frees it may wait
  // for can only come after those reads.
  assign rob_rd_ready = ~s1_valid_q | s1_wait_q;
  assign rd_take      = rsm_rd_valid & rob_rd_ready;

  rsf_ram_sp #(
      .DEPTH (RSF_ROB_CELLS),
      .WIDTH (RSF_CELL_ECC_BITS),
      .ADDR_W(RSF_ROB_AW)
  ) u_cell_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (s1_write_go | rd_take),
      .we   (s1_write_go),
      .addr (s1_write_go ? alloc_addr : rsm_rd_addr),
      .wdata({cell_check, s1_data_q}),
      .rdata(cell_rdata)
  );

  always @(posedge clk) begin
    if (rd_s1_q) begin
      cell_raw_q <= cell_rdata;
    end
  end

  rsf_secded_dec_w #(
      .LANES(RSF_ECC_LANES)
  ) u_cell_dec (
      .data      (cell_raw_q[RSF_CELL_BITS-1:0]),
      .check     (cell_raw_q[RSF_CELL_ECC_BITS-1:RSF_CELL_BITS]),
      .data_out  (rob_rd_data),
      .err_single(cell_single),
      .err_double(cell_double)
  );

  rsf_preg #(
      .WIDTH(2)
  ) u_rd_stage (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({rd_s1_q, rd_take}),
      .q    ({rd_s2_q, rd_s1_q}),
      .err  (ctl_err[1])
  );

  assign rob_rd_valid = rd_s2_q;
  assign rob_rd_uncorr = cell_double;

  // Metadata memory
  assign meta_wdata[MetaSeqLo+:RSF_SEQ_W] = s1_seq;
  assign meta_wdata[MetaWinLo+:RSF_WIN_W] = s1_win;
  assign meta_wdata[MetaSop] = s1_hdr_q[RSF_HDR_SOP];
  assign meta_wdata[MetaEop] = s1_hdr_q[RSF_HDR_EOP];
  assign meta_wdata[MetaSizeLo+:RSF_SIZE_W] = s1_hdr_q[RSF_HDR_SIZE_HI:RSF_HDR_SIZE_LO];
  assign meta_wdata[MetaSched] = 1'b0;
  assign meta_wdata[MetaRelLo+:MetaRelW] = {MetaRelW{1'b0}};
  assign meta_wdata[MetaNextLo+:RSF_ROB_AW] = {RSF_ROB_AW{1'b0}};

  rsf_secded_enc u_meta_enc (
      .data ({{(SecdedW - MetaDataW) {1'b0}}, meta_wdata}),
      .lat  (sm_latent),
      .check(meta_wcheck)
  );

  rsf_ram_sp #(
      .DEPTH (RSF_ROB_CELLS),
      .WIDTH (SecdedW),
      .ADDR_W(RSF_ROB_AW)
  ) u_meta_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (s1_write_go | r1_valid_q),
      .we   (s1_write_go),
      .addr (s1_write_go ? alloc_addr : order_rdata[RSF_ROB_AW-1:0]),
      .wdata({meta_wcheck, meta_wdata}),
      .rdata(meta_rdata)
  );

  rsf_secded_dec u_meta_dec (
      .data      ({{(SecdedW - MetaDataW) {1'b0}}, meta_rdata[MetaDataW-1:0]}),
      .check     (meta_rdata[SecdedW-1:MetaDataW]),
      .data_out  (meta_fixed),
      .err_single(meta_single),
      .err_double(meta_double)
  );

  // A correction into the padding bits means a multi-bit error
  assign meta_bad = meta_double | (|meta_fixed[SecdedW-1:MetaDataW]);

  // Order table, {zero, parity, address}
  assign order_en = s1_write_go | release_go | flush_issue;
  assign order_addr = s1_write_go ? {s1_win, s1_seq[OffsetW-1:0]} :
                      release_go  ? {release_win, release_expected[OffsetW-1:0]} :
                                    {flush_win_q, flush_bit};
  assign order_wdata = {{(OrderW - RSF_ROB_AW - 1) {1'b0}}, (^alloc_addr) ^ sm_latent, alloc_addr};
  assign r1_order_ok = ~^order_rdata;

  rsf_ram_sp #(
      .DEPTH (RSF_REORDER_ENTRIES),
      .WIDTH (OrderW),
      .ADDR_W(RSF_REORDER_AW)
  ) u_order_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (order_en),
      .we   (s1_write_go),
      .addr (order_addr),
      .wdata(order_wdata),
      .rdata(order_rdata)
  );

  // Free map
  rsf_rob_free #(
      .CELLS (RSF_ROB_CELLS),
      .ADDR_W(RSF_ROB_AW)
  ) u_free (
      .clk        (clk),
      .rst_n      (rst_n),
      .lat        (sm_latent),
      .alloc      (s1_write_go),
      .alloc_addr (alloc_addr),
      .alloc_any  (alloc_any),
      .free_a     (rsm_free_valid),
      .free_a_addr(rsm_free_addr),
      .free_b     (flush_read_q & r1_order_ok),
      .free_b_addr(order_rdata[RSF_ROB_AW-1:0]),
      .double_free(double_free),
      .err        (free_err)
  );

  // Windows
  genvar w;
  generate
    for (w = 0; w < RSF_NUM_WIN; w = w + 1) begin : g_win
      wire [RSF_SEQ_W-1:0] expected;
      wire                 sync_hit;
      wire [    SkipW-1:0] free_count;

      assign sync_hit = crd_win_sync_valid & (crd_win_sync_win == w);
      assign free_count = {{(SkipW - 1) {1'b0}}, rsm_free_valid & (rsm_free_win == w)} +
                          ((skip_credit && rob_rel_win == w) ? rob_rel_addr[SkipW-1:0] : {SkipW{1'b0}});

      rsf_rob_win u_win (
          .clk         (clk),
          .rst_n       (rst_n),
          .lat         (sm_latent),
          .sync        (sync_hit),
          .sync_seq    (crd_win_sync_seq),
          .release_cell(release_go & (release_win == w)),
          .skip        (skip_go & (scan_win == w)),
          .skip_count  (skip_count),
          .free_count  (free_count),
          .set_valid   (s1_write_go & (s1_win == w)),
          .set_bit     (s1_seq[OffsetW-1:0]),
          .clear_valid (flush_issue & (flush_win_q == w)),
          .clear_bit   (flush_bit),
          .visit       (scan_active & (scan_win == w)),
          .waiting     (waiting),
          .expected    (expected),
          .freed       (freed_bus[w*RSF_SEQ_W+:RSF_SEQ_W]),
          .present     (present_bus[w*RSF_WINDOW+:RSF_WINDOW]),
          .wait_count  (wait_bus[w*WaitW+:WaitW]),
          .err         (win_err[w])
      );

      assign expected_bus[w*RSF_SEQ_W+:RSF_SEQ_W] = expected;
      assign release_req[w] = present_bus[w*RSF_WINDOW+{26'd0, expected[OffsetW-1:0]}] &
                              ~flush_pend_q[w] & ~sync_hit;
    end
  endgenerate

  assign rob_win_freed = freed_bus;

  // Release, one window per cycle through the order table and metadata
  rsf_rr_arb #(
      .N    (RSF_NUM_WIN),
      .IDX_W(RSF_WIN_W)
  ) u_release_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .lat      (sm_latent),
      .req      (release_req),
      .advance  (release_go),
      .grant    (release_grant_unused),
      .grant_idx(release_win),
      .any      (release_any),
      .err      (arb_err)
  );

  assign desc_committed = desc_count + {{(DescCntW - 1) {1'b0}}, r1_valid_q} +
                          {{(DescCntW - 1) {1'b0}}, r2_valid_q};
  assign release_expected = expected_bus[release_win*RSF_SEQ_W+:RSF_SEQ_W];
  // Releases yield to a new cell, but not to one that is stuck on a flush or
  // a full memory, since only releases can end that wait.
  assign release_go = release_any & (~s1_valid_q | s1_stuck_q) & flush_idle & ~(|flush_pend_q) & ~skip_go &
                      (desc_committed < DescLimit);

  rsf_preg #(
      .WIDTH(2)
  ) u_release_stage (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({r1_valid_q, release_go}),
      .q    ({r2_valid_q, r1_valid_q}),
      .err  (ctl_err[2])
  );

  always @(posedge clk) begin
    if (release_go) begin
      r1_win_q <= release_win;
      r1_seq_q <= release_expected;
    end
    if (r1_valid_q) begin
      r2_win_q      <= r1_win_q;
      r2_seq_q      <= r1_seq_q;
      r2_addr_q     <= order_rdata[RSF_ROB_AW-1:0];
      r2_order_ok_q <= r1_order_ok;
    end
  end

  // The stored sequence number must be the expected one, or the table is corrupt
  rsf_seqcmp_chk u_cmp_release (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (sm_latent),
      .use_valid (r2_valid_q),
      .a         (meta_fixed[MetaSeqLo+:RSF_SEQ_W]),
      .b         (r2_seq_q),
      .diff      (release_diff_unused),
      .a_behind_b(cmp_behind_unused[3]),
      .equal     (release_equal),
      .tv_req    (sm_tv_req),
      .err       (cmp_err[3]),
      .tv_done   (cmp_done_unused[3])
  );

  assign r2_match = release_equal & (meta_fixed[MetaWinLo+:RSF_WIN_W] == r2_win_q) &
                    ~meta_fixed[MetaSched];
  assign r2_ok = r2_order_ok_q & ~meta_bad & r2_match;

  // A bad entry is never freed because its address may belong to a live
  // cell, so the cell leaks and the fault output stops the block. The
  // release goes out as a null descriptor of one sequence number.

  // Gap scanner, one window per cycle. The idle cycle at the end of each
  // round is where the source comparator gets to run its test vectors.
  assign scan_active = ~scan_q[ScanW-1];
  assign scan_d = scan_active ? scan_q + 1'b1 : {ScanW{1'b0}};
  assign scan_win = scan_q[RSF_WIN_W-1:0];
  assign scan_expected = expected_bus[scan_win*RSF_SEQ_W+:RSF_SEQ_W];
  assign scan_row = present_bus[scan_win*RSF_WINDOW+:RSF_WINDOW];
  assign scan_wait = wait_bus[scan_win*WaitW+:WaitW];

  rsf_preg #(
      .WIDTH(ScanW)
  ) u_scan (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (scan_d),
      .q    (scan_q),
      .err  (ctl_err[3])
  );

  rsf_seqcmp_chk u_cmp_source (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (sm_latent),
      .use_valid (scan_active),
      .a         (crd_win_src_next[scan_win*RSF_SEQ_W+:RSF_SEQ_W]),
      .b         (scan_expected),
      .diff      (source_diff),
      .a_behind_b(source_behind),
      .equal     (source_equal),
      .tv_req    (sm_tv_req),
      .err       (cmp_err[4]),
      .tv_done   (cmp_done_unused[4])
  );

  assign scan_head = scan_row[scan_expected[OffsetW-1:0]];
  assign scan_any = |scan_row;
  assign waiting = scan_active & ~flush_pend_q[scan_win] & ~scan_head &
                   (scan_any | (crd_win_synced[scan_win] & ~source_behind & ~source_equal));

  // The timeout is counted in visits of 65 cycles, rounded up
  assign wait_round = {1'b0, csr_gap_timeout} + {{(RSF_TMO_W + 1 - WaitW) {1'b0}}, WaitRound};
  assign wait_limit = wait_round[RSF_TMO_W:WaitShift];

  assign skip_go = waiting & (scan_wait >= wait_limit) & flush_idle & ~r1_valid_q & ~r2_valid_q &
                   ~desc_full & ~(crd_win_sync_valid & (crd_win_sync_win == scan_win));

  // Skip to the next present cell, or to the source's next_seq
  assign scan_ahead = scan_row & ({RSF_WINDOW{1'b1}} << scan_expected[OffsetW-1:0]);
  assign scan_pick = (|scan_ahead) ? scan_ahead : scan_row;
  assign scan_pick_idx = lowest_index(scan_pick);
  assign skip_dist = scan_pick_idx - scan_expected[OffsetW-1:0];
  assign skip_count = scan_any ? {{(RSF_SEQ_W - OffsetW) {1'b0}}, skip_dist} :
                      (source_diff > WindowSize) ? WindowSize : source_diff;

  // Sync flush, walks the presence bits of one window at a time
  always @* begin
    flush_pend_d = flush_pend_q;
    if (flush_done) begin
      flush_pend_d[flush_win_q] = 1'b0;
    end
    if (crd_win_sync_valid) begin
      flush_pend_d[crd_win_sync_win] = 1'b1;
    end
  end

  rsf_preg #(
      .WIDTH(RSF_NUM_WIN)
  ) u_flush_pend (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (flush_pend_d),
      .q    (flush_pend_q),
      .err  (ctl_err[4])
  );

  assign flush_pick = lowest_index(flush_pend_q);
  assign flush_row  = present_bus[flush_win_q*RSF_WINDOW+:RSF_WINDOW];
  assign flush_bit  = lowest_index(flush_row);

  always @* begin
    flush_state_d = flush_state_q;
    flush_idle    = 1'b0;
    flush_start   = 1'b0;
    flush_issue   = 1'b0;
    flush_done    = 1'b0;
    flush_fsm_err = 1'b0;
    case (flush_state_q)
      RSF_FSM_S0: begin
        flush_idle = 1'b1;
        if ((|flush_pend_q) && !r1_valid_q && !r2_valid_q) begin
          flush_start   = 1'b1;
          flush_state_d = RSF_FSM_S1;
        end
      end
      RSF_FSM_S1: begin
        flush_issue = (|flush_row) & ~s1_write_go;
        if (!(|flush_row) && !flush_read_q) begin
          flush_state_d = RSF_FSM_S2;
        end
      end
      RSF_FSM_S2: begin
        if (!desc_full) begin
          flush_done    = 1'b1;
          flush_state_d = RSF_FSM_S0;
        end
      end
      default: begin
        flush_fsm_err = 1'b1;
      end
    endcase
  end

  rsf_preg #(
      .WIDTH      (RSF_FSM_W),
      .RESET_VALUE(RSF_FSM_S0)
  ) u_flush_state (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (flush_state_d),
      .q    (flush_state_q),
      .err  (ctl_err[5])
  );

  rsf_preg #(
      .WIDTH(RSF_WIN_W)
  ) u_flush_win (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (flush_start),
      .d    (flush_pick),
      .q    (flush_win_q),
      .err  (win_flush_err)
  );

  rsf_preg #(
      .WIDTH(1)
  ) u_flush_read (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (flush_issue),
      .q    (flush_read_q),
      .err  (flush_read_err)
  );

  // Descriptor queue toward rsf_rsm
  assign desc_push = r2_valid_q | flush_done | skip_go;

  always @* begin
    if (r2_valid_q) begin
      desc_wdata = {
        r2_win_q,
        r2_ok ? r2_addr_q : OneSkip,
        meta_fixed[MetaSop],
        meta_fixed[MetaEop],
        meta_fixed[MetaSizeLo+:RSF_SIZE_W],
        ~r2_ok,
        1'b0,
        1'b0
      };
    end else if (flush_done) begin
      desc_wdata = {flush_win_q, {(RSF_ROB_AW + RSF_SIZE_W + 4) {1'b0}}, 1'b1};
    end else begin
      desc_wdata = {scan_win, skip_count[RSF_ROB_AW-1:0], {(RSF_SIZE_W + 2) {1'b0}}, 1'b1, 2'b00};
    end
  end

  rsf_fifo #(
      .WIDTH(DescW),
      .DEPTH(DescDepth),
      .CNT_W(DescCntW)
  ) u_desc (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .push (desc_push),
      .wdata(desc_wdata),
      .pop  (desc_pop),
      .rdata(desc_rdata),
      .full (desc_full),
      .empty(desc_empty),
      .count(desc_count),
      .err  (desc_err)
  );

  assign desc_pop = rsm_rel_ready & ~desc_empty;

  // A null descriptor carries the number of sequence numbers it skipped in
  // its address field, and freed moves over them only when rsf_rsm has taken
  // it. freed then never passes a gap that rsf_rsm has not seen yet.
  assign skip_credit = desc_pop & rob_rel_null & ~rob_rel_flush;
  assign rob_rel_valid = ~desc_empty;
  assign {rob_rel_win, rob_rel_addr, rob_rel_sop, rob_rel_eop, rob_rel_size,
          rob_rel_null, rob_rel_sched, rob_rel_flush} = desc_rdata;

  // The scheduled path is not built, so its configuration, the timebase
  // and the plane tag are not used here. The kill input needs no action in
  // the resequencer, and the checked comparators are only partly used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^{
    csr_sched_part,
    csr_delay,
    cal_time,
    spr_rx_plane,
    sm_kill,
    cmp_behind_unused,
    cmp_equal_unused,
    cmp_done_unused,
    release_diff_unused,
    release_grant_unused,
    meta_fixed[MetaDataW-1:MetaRelLo],
    wait_round[WaitShift-1:0]
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // Drops, events and checkers
  assign rob_drop_evt[RSF_DROP_ROB_UNSYNCED-RSF_DROP_ROB_UNSYNCED] = s1_drop_unsynced;
  assign rob_drop_evt[RSF_DROP_ROB_WINDOW-RSF_DROP_ROB_UNSYNCED] = s1_drop_window;
  assign rob_drop_evt[RSF_DROP_ROB_DUPLICATE-RSF_DROP_ROB_UNSYNCED] = s1_drop_dup;
  assign rob_drop_evt[RSF_DROP_ROB_RESYNC-RSF_DROP_ROB_UNSYNCED] = flush_read_q;
  assign rob_drop_evt[RSF_DROP_SCHED_LATE-RSF_DROP_ROB_UNSYNCED] = 1'b0;
  assign rob_drop_evt[RSF_DROP_SCHED_CLOSE-RSF_DROP_ROB_UNSYNCED] = 1'b0;
  assign rob_drop_evt[RSF_DROP_SCHED_FAR-RSF_DROP_ROB_UNSYNCED] = 1'b0;
  assign rob_drop_evt[RSF_DROP_SCHED_PART_FULL-RSF_DROP_ROB_UNSYNCED] = s1_drop_sched & cal_locked;
  assign rob_drop_evt[RSF_DROP_SCHED_ORDER-RSF_DROP_ROB_UNSYNCED] = 1'b0;
  assign rob_drop_evt[RSF_DROP_SCHED_UNLOCKED-RSF_DROP_ROB_UNSYNCED] = s1_drop_sched & ~cal_locked;
  assign rob_drop_evt[RSF_DROP_SCHED_MISMATCH-RSF_DROP_ROB_UNSYNCED] = 1'b0;

  assign rob_ecc_corr_evt = (rd_s2_q & cell_single) | (r2_valid_q & meta_single & ~meta_bad);

  assign rob_chk[RSF_CHK_PARITY] = (|ctl_err) | (|win_err) | win_flush_err | flush_read_err | s1_wait_err | s1_stuck_err |
                                   free_err | double_free | arb_err | desc_err |
                                   (flush_read_q & ~r1_order_ok) |
                                   (r2_valid_q & ~r2_order_ok_q) |
                                   (r2_valid_q & ~meta_bad & ~r2_match);
  assign rob_chk[RSF_CHK_FSM] = flush_fsm_err;
  assign rob_chk[RSF_CHK_TVEC] = |cmp_err;
  assign rob_chk[RSF_CHK_RELCMP] = 1'b0;
  assign rob_chk[RSF_CHK_ECC1] = rob_ecc_corr_evt;
  assign rob_chk[RSF_CHK_ECC2] = (rd_s2_q & cell_double) | (r2_valid_q & meta_bad);
  assign rob_chk[RSF_CHK_CRC] = 1'b0;

endmodule
