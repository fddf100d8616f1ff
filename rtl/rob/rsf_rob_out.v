// Reorder table and release path of the resequencer.
// An accepted credit cell leaves its address in the reorder table at its
// window and offset. Releases, skips and owed flushes of the window pipeline
// go through one queue, and a release reads its metadata and checks the
// stored window and sequence number before its descriptor goes to rsf_rsm.
module rsf_rob_out (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        lat,
    input  wire        tv_req,
    input  wire        s3_write,
    input  wire        s3_release,
    input  wire        s3_skip,
    input  wire        s3_flush,
    input  wire [ 5:0] s3_win,
    input  wire [11:0] s3_seq,
    input  wire [ 2:0] s3_epoch,
    input  wire [ 8:0] alloc_addr,
    input  wire        flush_issue,
    input  wire [11:0] flush_read_addr,
    input  wire        flush_read_q,
    output wire [13:0] order_entry,
    input  wire [ 1:0] inflight,
    output wire        rel_allow,
    input  wire        mem_busy,
    output wire        check_read,
    output wire [ 8:0] check_addr,
    output wire        check_load,
    input  wire [11:0] meta_seq,
    input  wire [ 5:0] meta_win,
    input  wire        meta_sop,
    input  wire        meta_eop,
    input  wire [ 5:0] meta_size,
    input  wire        meta_sched,
    input  wire        meta_single,
    input  wire        meta_bad,
    input  wire        rsm_rel_ready,
    output wire        rob_rel_valid,
    output wire [ 5:0] rob_rel_win,
    output wire [ 8:0] rob_rel_addr,
    output wire        rob_rel_sop,
    output wire        rob_rel_eop,
    output wire [ 5:0] rob_rel_size,
    output wire        rob_rel_null,
    output wire        rob_rel_flush,
    output wire [ 2:0] rob_rel_epoch,
    output wire        ecc_single,
    output wire        order_flag_q,
    output wire        check_bad,
    output wire        tv_err,
    output wire        err
);

  // Shared constants, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer OffsetW = 6;

  // Reorder table entry {spare, check, address}
  localparam integer OrderW = 16;
  localparam integer OrderCheckW = 5;

  // Queue entry toward the metadata check {kind, win, seq, epoch, addr, ok}
  localparam [1:0] EntryRel = 2'd0;
  localparam [1:0] EntryNull = 2'd1;
  localparam [1:0] EntryFlush = 2'd2;
  localparam integer EntryW = 2 + RSF_WIN_W + RSF_SEQ_W + RSF_EPOCH_W + RSF_ROB_AW + 1;
  localparam integer QueueDepth = 8;
  localparam integer QueueCntW = 4;

  // Release descriptor {win, addr, sop, eop, size, null, flush, epoch}
  localparam integer DescW = RSF_WIN_W + RSF_ROB_AW + RSF_SIZE_W + 4 + RSF_EPOCH_W;
  localparam integer DescDepth = 8;
  localparam integer DescCntW = 4;
  localparam integer DescLast = DescDepth - 1;
  localparam [4:0] DescBudget = DescLast[4:0];

  // Reorder table
  wire                      order_en;
  wire                      order_we;
  wire [RSF_REORDER_AW-1:0] order_addr;
  wire [        OrderW-1:0] order_wdata;
  wire [        OrderW-1:0] order_rdata;
  wire [   OrderCheckW-1:0] order_wcheck;
  wire [    RSF_ROB_AW-1:0] order_fixed;
  wire                      order_single;
  wire                      order_double;

  // Release queue and metadata check
  wire                      s4_valid_q;
  wire                      s4_null_q;
  wire                      s4_flush_q;
  wire                      s4_rel;
  wire [     RSF_WIN_W-1:0] s4_win_q;
  wire [     RSF_SEQ_W-1:0] s4_seq_q;
  wire [   RSF_EPOCH_W-1:0] s4_epoch_q;
  wire                      queue_push;
  reg  [        EntryW-1:0] queue_wdata;
  wire [        EntryW-1:0] queue_head;
  wire                      queue_pop;
  wire                      queue_empty;
  wire                      queue_full;
  wire [     QueueCntW-1:0] queue_count;
  wire                      queue_err;
  wire                      m1_valid_q;
  wire                      m2_valid_q;
  wire [        EntryW-1:0] m1_entry_q;
  wire [        EntryW-1:0] m2_entry_q;
  wire [               1:0] m2_kind;
  wire [     RSF_WIN_W-1:0] m2_win;
  wire [     RSF_SEQ_W-1:0] m2_seq;
  wire [   RSF_EPOCH_W-1:0] m2_epoch;
  wire [    RSF_ROB_AW-1:0] m2_addr;
  wire                      m2_order_ok;
  wire                      m2_rel;
  wire                      release_equal;
  wire                      m2_match;
  wire                      m2_ok;
  wire [     RSF_SEQ_W-1:0] release_diff_unused;
  wire                      release_behind_unused;
  wire                      release_done_unused;

  // Descriptor queue
  reg  [         DescW-1:0] desc_wdata;
  wire [         DescW-1:0] desc_rdata;
  wire                      desc_push;
  wire                      desc_pop;
  wire                      desc_full;
  wire                      desc_empty;
  wire [      DescCntW-1:0] desc_count;
  wire                      desc_err;
  wire [               4:0] committed;
  wire [               5:0] ctl_err;

  // Reorder table, written by an accepted cell, read by a release or the flush
  assign order_en = s3_write | s3_release | flush_issue;
  assign order_we = s3_write;
  assign order_addr = s3_write | s3_release ? {s3_win, s3_seq[OffsetW-1:0]} : flush_read_addr;
  assign order_wdata = {{(OrderW - OrderCheckW - RSF_ROB_AW) {1'b0}}, order_wcheck, alloc_addr};

  rsf_ram_sp #(
      .DEPTH (RSF_REORDER_ENTRIES),
      .WIDTH (OrderW),
      .ADDR_W(RSF_REORDER_AW)
  ) u_order_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (order_en),
      .we   (order_we),
      .addr (order_addr),
      .wdata(order_wdata),
      .rdata(order_rdata)
  );

  assign order_entry = order_rdata[RSF_ROB_AW+OrderCheckW-1:0];

  rsf_rob_ocode u_order_code (
      .enc_data  (alloc_addr),
      .lat       (lat),
      .enc_check (order_wcheck),
      .dec_data  (order_rdata[RSF_ROB_AW-1:0]),
      .dec_check (order_rdata[RSF_ROB_AW+:OrderCheckW]),
      .dec_fixed (order_fixed),
      .dec_single(order_single),
      .dec_double(order_double)
  );

  rsf_preg #(
      .WIDTH(1)
  ) u_order_flag (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ((s4_rel | flush_read_q) & order_double),
      .q    (order_flag_q),
      .err  (ctl_err[0])
  );

  // Stage 4, a release with its address, a skip or an owed flush
  rsf_preg #(
      .WIDTH(3)
  ) u_s4 (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({s3_release | s3_skip | s3_flush, s3_skip, s3_flush}),
      .q    ({s4_valid_q, s4_null_q, s4_flush_q}),
      .err  (ctl_err[1])
  );

  assign s4_rel = s4_valid_q & ~s4_null_q & ~s4_flush_q;

  rsf_preg #(
      .WIDTH(RSF_WIN_W + RSF_SEQ_W + RSF_EPOCH_W)
  ) u_s4_word (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (s3_release | s3_skip | s3_flush),
      .d    ({s3_win, s3_seq, s3_epoch}),
      .q    ({s4_win_q, s4_seq_q, s4_epoch_q}),
      .err  (ctl_err[2])
  );

  assign queue_push = s4_valid_q;

  always @* begin
    if (s4_flush_q) begin
      queue_wdata = {EntryFlush, s4_win_q, {RSF_SEQ_W{1'b0}}, s4_epoch_q, {RSF_ROB_AW{1'b0}}, 1'b1};
    end else begin
      queue_wdata = {
        s4_null_q ? EntryNull : EntryRel,
        s4_win_q,
        s4_seq_q,
        s4_epoch_q,
        order_fixed,
        s4_null_q | ~order_double
      };
    end
  end

  rsf_fifo #(
      .WIDTH(EntryW),
      .DEPTH(QueueDepth),
      .CNT_W(QueueCntW)
  ) u_queue (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .push (queue_push),
      .wdata(queue_wdata),
      .pop  (queue_pop),
      .rdata(queue_head),
      .full (queue_full),
      .empty(queue_empty),
      .count(queue_count),
      .err  (queue_err)
  );

  // A release reads its metadata when the memory is free of the
  // scheduled read and the cell write
  assign check_read = ~queue_empty & (queue_head[EntryW-1-:2] == EntryRel) & ~mem_busy;
  assign check_addr = queue_head[1+:RSF_ROB_AW];
  assign queue_pop  = ~queue_empty & ((queue_head[EntryW-1-:2] != EntryRel) | check_read);

  rsf_preg #(
      .WIDTH(2)
  ) u_m (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({m1_valid_q, queue_pop}),
      .q    ({m2_valid_q, m1_valid_q}),
      .err  (ctl_err[3])
  );

  rsf_preg #(
      .WIDTH(EntryW)
  ) u_m1_entry (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (queue_pop),
      .d    (queue_head),
      .q    (m1_entry_q),
      .err  (ctl_err[4])
  );

  rsf_preg #(
      .WIDTH(EntryW)
  ) u_m2_entry (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (m1_valid_q),
      .d    (m1_entry_q),
      .q    (m2_entry_q),
      .err  (ctl_err[5])
  );

  assign check_load = m1_valid_q & (m1_entry_q[EntryW-1-:2] == EntryRel);

  assign {m2_kind, m2_win, m2_seq, m2_epoch, m2_addr, m2_order_ok} = m2_entry_q;
  assign m2_rel = m2_valid_q & (m2_kind == EntryRel);

  // The stored sequence number must be the released one, or the tables are corrupt
  rsf_seqcmp_chk u_cmp_release (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (lat),
      .use_valid (m2_rel),
      .a         (meta_seq),
      .b         (m2_seq),
      .diff      (release_diff_unused),
      .a_behind_b(release_behind_unused),
      .equal     (release_equal),
      .tv_req    (tv_req),
      .err       (tv_err),
      .tv_done   (release_done_unused)
  );

  assign m2_match = release_equal & (meta_win == m2_win) & ~meta_sched;
  assign m2_ok = m2_order_ok & ~meta_bad & m2_match;

  // A bad entry is never freed because its address may belong to a live
  // cell, so the cell leaks and the fault output stops the block. The
  // release goes out as a null descriptor of one sequence number.
  assign desc_push = m2_valid_q;

  always @* begin
    if (m2_kind == EntryRel) begin
      desc_wdata = {
        m2_win,
        m2_ok ? m2_addr : {{(RSF_ROB_AW - 1) {1'b0}}, 1'b1},
        meta_sop,
        meta_eop,
        meta_size,
        ~m2_ok,
        1'b0,
        m2_epoch
      };
    end else if (m2_kind == EntryNull) begin
      desc_wdata = {m2_win, m2_seq[RSF_ROB_AW-1:0], {(RSF_SIZE_W + 2) {1'b0}}, 2'b10, m2_epoch};
    end else begin
      desc_wdata = {m2_win, {(RSF_ROB_AW + RSF_SIZE_W + 2) {1'b0}}, 2'b01, m2_epoch};
    end
  end

  rsf_fifo #(
      .WIDTH(DescW),
      .DEPTH(DescDepth),
      .CNT_W(DescCntW)
  ) u_desc (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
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
  assign rob_rel_valid = ~desc_empty;
  assign {rob_rel_win, rob_rel_addr, rob_rel_sop, rob_rel_eop, rob_rel_size,
          rob_rel_null, rob_rel_flush, rob_rel_epoch} = desc_rdata;

  // Releases, skips and flush descriptors start only with room for their descriptor
  assign committed = {1'b0, desc_count} + {1'b0, queue_count} + {3'd0, inflight} +
                     {4'd0, s4_valid_q} + {4'd0, m1_valid_q} + {4'd0, m2_valid_q};
  assign rel_allow = committed < DescBudget;

  assign ecc_single = (m2_rel & meta_single & ~meta_bad) | ((s4_rel | flush_read_q) & order_single);
  assign check_bad = m2_rel & ~meta_bad & ~m2_match;
  assign err = (|ctl_err) | queue_err | desc_err;

  // The checked comparator is only partly used
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_out = ^{
    desc_full,
    queue_full,
    order_rdata[OrderW-1:RSF_ROB_AW+OrderCheckW],
    release_diff_unused,
    release_behind_unused,
    release_done_unused
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
