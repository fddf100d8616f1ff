// Resequencer for the credit classes and release of scheduled cells.
// A credit cell waits in the input stage while its window decides on it in
// rsf_rob_wpipe, and an accepted cell goes to the cell memory and metadata
// with its address in the reorder table. Releases, skips and sync flushes
// leave through one queue toward rsf_rsm after a metadata check. Scheduled
// cells are admitted by rsf_rob_rel and read back at their release time.
module rsf_rob (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         csr_enable,
    input  wire [ 15:0] csr_gap_timeout,
    input  wire [  8:0] csr_sched_part,
    input  wire [ 12:0] csr_delay,
    input  wire [ 47:0] cal_time,
    input  wire         cal_locked,
    input  wire         cal_sf_start,
    input  wire         spr_rx_valid,
    input  wire [  1:0] spr_rx_plane,
    input  wire [ 63:0] spr_rx_hdr,
    input  wire [511:0] spr_rx_data,
    output wire         rob_rx_ready,
    input  wire         spr_stamp_valid,
    input  wire [  3:0] spr_stamp_src,
    input  wire [  1:0] spr_stamp_plane,
    input  wire [ 23:0] spr_stamp_ts,
    input  wire         spr_stamp_close,
    input  wire [  3:0] spr_stamp_up_mask,
    input  wire [  3:0] spr_plane_up,
    input  wire         crd_peer_upd_valid,
    input  wire [  3:0] crd_peer_upd_peer,
    input  wire [  3:0] crd_peer_upd_rx_mask,
    input  wire [  3:0] crd_peer_upd_tx_mask,
    input  wire         crd_peer_upd_restart,
    input  wire         crd_win_upd_valid,
    input  wire [  5:0] crd_win_upd_win,
    input  wire [ 11:0] crd_win_upd_limit,
    input  wire [ 11:0] crd_win_upd_src_next,
    input  wire         crd_win_upd_synced,
    input  wire         crd_sync_valid,
    input  wire [  5:0] crd_sync_win,
    input  wire [ 11:0] crd_sync_seq,
    input  wire [  2:0] crd_sync_epoch,
    output wire         rob_sync_ack_valid,
    output wire [  5:0] rob_sync_ack_win,
    output wire         rob_free_valid,
    output wire [  5:0] rob_free_win,
    output wire [ 11:0] rob_free_seq,
    output wire [  2:0] rob_free_epoch,
    output wire [  9:0] rob_drain_cells,
    output wire         rob_rel_valid,
    output wire [  5:0] rob_rel_win,
    output wire [  8:0] rob_rel_addr,
    output wire         rob_rel_sop,
    output wire         rob_rel_eop,
    output wire [  5:0] rob_rel_size,
    output wire         rob_rel_null,
    output wire         rob_rel_flush,
    output wire [  2:0] rob_rel_epoch,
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
    input  wire [  2:0] rsm_free_epoch,
    output wire         rob_sched_valid,
    output wire [  3:0] rob_sched_src,
    output wire [  1:0] rob_sched_class,
    output wire [ 11:0] rob_sched_seq,
    output wire         rob_sched_sop,
    output wire         rob_sched_eop,
    output wire [  5:0] rob_sched_size,
    output wire         rob_sched_uncorr,
    output wire [511:0] rob_sched_data,
    output wire [ 10:0] rob_drop_evt,
    output wire [ 10:0] rob_drop_twice,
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
  localparam integer DrainW = RSF_HELD_W;
  localparam [2:0] KindSync = 3'd2;
  localparam [2:0] KindArr = 3'd3;
  localparam [2:0] KindFlush = 3'd7;

  // Input stage
  wire                      x0_valid;
  wire [  RSF_HDR_BITS-1:0] x0_hdr;
  wire [ RSF_CELL_BITS-1:0] x0_data;
  wire [   RSF_PLANE_W-1:0] x0_plane;
  wire                      x0_done;
  wire [     RSF_WIN_W-1:0] x0_win;
  wire [     RSF_SEQ_W-1:0] x0_seq;
  wire [      RSF_TS_W-1:0] x0_ts;
  wire                      x0_sched;
  wire                      arr_valid;
  wire [     RSF_WIN_W-1:0] arr_win;
  wire [     RSF_SEQ_W-1:0] arr_seq;
  wire [      RSF_TS_W-1:0] arr_ts;
  wire                      arr_take;
  wire [               2:0] in_err;

  // Window pipeline
  wire                      sync_pend_q;
  wire [     RSF_WIN_W-1:0] sync_win_q;
  wire [     RSF_SEQ_W-1:0] sync_seq_q;
  wire [   RSF_EPOCH_W-1:0] sync_epoch_q;
  wire                      sync_active_q;
  wire                      sync_take;
  wire                      rel_allow;
  wire [               1:0] inflight;
  wire                      query_valid;
  wire [      RSF_EP_W-1:0] query_src;
  wire [      RSF_TS_W-1:0] query_ts;
  wire                      query_lost;
  wire                      query_decidable;
  wire                      s3_valid;
  wire [               2:0] s3_kind;
  wire [     RSF_WIN_W-1:0] s3_win;
  wire [     RSF_SEQ_W-1:0] s3_seq;
  wire [   RSF_EPOCH_W-1:0] s3_epoch;
  wire [     RSF_SEQ_W-1:0] s3_freed;
  wire [               3:0] s3_arr_result;
  wire                      s3_release;
  wire                      s3_skip;
  wire                      s3_skip_plane;
  wire                      s3_free_out;
  wire                      s3_drain_dec;
  wire [               9:0] s3_drain_add;
  wire [    RSF_WINDOW-1:0] s3_flush_row;
  wire                      s3_arr;
  wire                      s3_accept;
  wire                      pipe_tv_err;
  wire                      pipe_single;
  wire                      pipe_double_q;
  wire                      pipe_err;

  // Cell write and scheduled release
  wire                      w_req;
  wire                      w_go;
  wire                      w_pending_q;
  wire [    RSF_ROB_AW-1:0] w_addr;
  wire [    RSF_ROB_AW-1:0] alloc_addr;
  wire                      alloc_any;
  wire                      double_free;
  wire                      rel_arr_valid;
  wire                      sched_full_drop;
  wire [               5:0] arr_drop;
  wire                      rel_valid;
  wire [    RSF_ROB_AW-1:0] rel_addr;
  wire                      rel_drop;
  wire                      rel_mismatch;
  wire                      rel_stepped;
  wire                      write_chk_parity;
  wire                      rel_chk_relcmp;
  wire                      rel_chk_tvec;

  // Memories and release path
  wire                      rd_take;
  wire [ RSF_CELL_BITS-1:0] cell_fixed;
  wire                      cell_single;
  wire                      cell_double;
  wire [     RSF_SEQ_W-1:0] meta_seq;
  wire [     RSF_WIN_W-1:0] meta_win;
  wire                      meta_sop;
  wire                      meta_eop;
  wire [    RSF_SIZE_W-1:0] meta_size;
  wire                      meta_sched;
  wire                      meta_single;
  wire                      meta_bad;
  wire                      meta_flag_q;
  wire                      check_read;
  wire [    RSF_ROB_AW-1:0] check_addr;
  wire                      check_load;
  wire                      check_bad;
  wire [              13:0] order_entry;
  wire                      order_flag_q;
  wire                      out_single;
  wire                      release_tv_err;
  wire [               1:0] mem_err;
  wire                      out_err;

  // Sync flush
  wire                      flush_issue;
  wire [RSF_REORDER_AW-1:0] flush_read_addr;
  wire                      flush_read_q;
  wire                      flush_free;
  wire [    RSF_ROB_AW-1:0] flush_addr;
  wire                      flush_drop;
  wire                      flush_done;
  wire [   RSF_NUM_WIN-1:0] owed;
  wire                      owed_valid;
  wire [     RSF_WIN_W-1:0] owed_win;
  wire                      owed_take;
  wire                      s3_flush;
  wire                      flush_fsm_err;
  wire                      flush_err;
  wire [        DrainW-1:0] drain_q;
  wire [        DrainW-1:0] drain_d;

  // Loss check and events
  wire                      loss_data;
  wire                      loss_tv_err;
  wire                      loss_err;
  wire                      loss_single;
  wire                      loss_double_q;
  wire [ RSF_ROB_NDROP-1:0] drop_d;
  wire [ RSF_ROB_NDROP-1:0] drop_q;
  wire [               1:0] twice_d;
  wire [               1:0] twice_q;
  wire                      corr_d;
  wire                      corr_q;
  wire                      drain_err;
  wire                      event_err;

  // Input stage and sync request
  assign s3_arr = s3_valid & (s3_kind == KindArr);
  assign s3_accept = s3_arr_result[3];
  assign x0_done = w_go | (s3_arr & (|s3_arr_result[2:0])) | sched_full_drop;

  rsf_rob_in u_in (
      .clk           (clk),
      .rst_n         (rst_n),
      .lat           (sm_latent),
      .csr_enable    (csr_enable),
      .spr_rx_valid  (spr_rx_valid),
      .spr_rx_plane  (spr_rx_plane),
      .spr_rx_hdr    (spr_rx_hdr),
      .spr_rx_data   (spr_rx_data),
      .rob_rx_ready  (rob_rx_ready),
      .crd_sync_valid(crd_sync_valid),
      .crd_sync_win  (crd_sync_win),
      .crd_sync_seq  (crd_sync_seq),
      .crd_sync_epoch(crd_sync_epoch),
      .sync_take     (sync_take),
      .flush_done    (flush_done),
      .alloc_any     (alloc_any),
      .arr_take      (arr_take),
      .s3_arr        (s3_arr),
      .s3_arr_result (s3_arr_result),
      .x0_done       (x0_done),
      .x0_valid      (x0_valid),
      .x0_hdr        (x0_hdr),
      .x0_data       (x0_data),
      .x0_plane      (x0_plane),
      .x0_win        (x0_win),
      .x0_seq        (x0_seq),
      .x0_ts         (x0_ts),
      .x0_sched      (x0_sched),
      .arr_valid     (arr_valid),
      .arr_win       (arr_win),
      .arr_seq       (arr_seq),
      .arr_ts        (arr_ts),
      .sync_pend_q   (sync_pend_q),
      .sync_win_q    (sync_win_q),
      .sync_seq_q    (sync_seq_q),
      .sync_epoch_q  (sync_epoch_q),
      .sync_active_q (sync_active_q),
      .err           (in_err)
  );

  rsf_rob_wpipe u_pipe (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lat                 (sm_latent),
      .csr_gap_timeout     (csr_gap_timeout),
      .crd_win_upd_valid   (crd_win_upd_valid),
      .crd_win_upd_win     (crd_win_upd_win),
      .crd_win_upd_limit   (crd_win_upd_limit),
      .crd_win_upd_src_next(crd_win_upd_src_next),
      .crd_win_upd_synced  (crd_win_upd_synced),
      .free_valid          (rsm_free_valid),
      .free_win            (rsm_free_win),
      .free_epoch          (rsm_free_epoch),
      .sync_valid          (sync_pend_q & ~sync_active_q),
      .sync_win            (sync_win_q),
      .sync_seq            (sync_seq_q),
      .sync_epoch          (sync_epoch_q),
      .sync_take           (sync_take),
      .arr_valid           (arr_valid),
      .arr_win             (arr_win),
      .arr_seq             (arr_seq),
      .arr_ts              (arr_ts),
      .arr_take            (arr_take),
      .rel_allow           (rel_allow),
      .inflight            (inflight),
      .block_valid         (sync_active_q),
      .block_win           (sync_win_q),
      .owed                (owed),
      .flush_valid         (owed_valid),
      .flush_win           (owed_win),
      .flush_take          (owed_take),
      .hold_valid          (x0_valid & ~x0_sched),
      .hold_win            (x0_win),
      .w_pending           (w_pending_q),
      .w_win               (x0_win),
      .w_offset            (x0_seq[OffsetW-1:0]),
      .alloc_any           (alloc_any),
      .query_valid         (query_valid),
      .query_src           (query_src),
      .query_ts            (query_ts),
      .query_lost          (query_lost),
      .s3_valid            (s3_valid),
      .s3_kind             (s3_kind),
      .s3_win              (s3_win),
      .s3_seq              (s3_seq),
      .s3_epoch            (s3_epoch),
      .s3_freed            (s3_freed),
      .s3_arr_result       (s3_arr_result),
      .s3_release          (s3_release),
      .s3_skip             (s3_skip),
      .s3_skip_plane       (s3_skip_plane),
      .s3_free_out         (s3_free_out),
      .s3_drain_dec        (s3_drain_dec),
      .s3_drain_add        (s3_drain_add),
      .s3_flush_row        (s3_flush_row),
      .tv_req              (sm_tv_req),
      .tv_err              (pipe_tv_err),
      .ecc_single          (pipe_single),
      .ecc_double_q        (pipe_double_q),
      .err                 (pipe_err)
  );

  // Stamps from credit cells as they become present. Scheduled cells carry
  // the calendar timebase, which can step, so they stay out of the loss rule.
  assign loss_data = s3_arr & (|s3_arr_result);

  rsf_rob_loss u_loss (
      .clk             (clk),
      .rst_n           (rst_n),
      .lat             (sm_latent),
      .take_valid      (spr_rx_valid & rob_rx_ready),
      .take_src        (spr_rx_hdr[RSF_HDR_SRC_HI:RSF_HDR_SRC_LO]),
      .take_plane      (spr_rx_plane),
      .data_valid      (loss_data),
      .data_src        (x0_hdr[RSF_HDR_SRC_HI:RSF_HDR_SRC_LO]),
      .data_plane      (x0_plane),
      .data_ts         (x0_ts),
      .stamp_valid     (spr_stamp_valid),
      .stamp_src       (spr_stamp_src),
      .stamp_plane     (spr_stamp_plane),
      .stamp_ts        (spr_stamp_ts),
      .stamp_close     (spr_stamp_close),
      .stamp_up_mask   (spr_stamp_up_mask),
      .peer_upd_valid  (crd_peer_upd_valid),
      .peer_upd_peer   (crd_peer_upd_peer),
      .peer_upd_tx_mask(crd_peer_upd_tx_mask),
      .peer_upd_restart(crd_peer_upd_restart),
      .plane_up        (spr_plane_up),
      .query_valid     (query_valid),
      .query_src       (query_src),
      .query_ts        (query_ts),
      .lost            (query_lost),
      .decidable       (query_decidable),
      .ecc_single      (loss_single),
      .ecc_double_q    (loss_double_q),
      .tv_req          (sm_tv_req),
      .tv_err          (loss_tv_err),
      .err             (loss_err)
  );

  // Cell write, scheduled admission and release, free map
  rsf_rob_write u_write (
      .clk            (clk),
      .rst_n          (rst_n),
      .lat            (sm_latent),
      .tv_req         (sm_tv_req),
      .csr_enable     (csr_enable),
      .csr_delay      (csr_delay),
      .csr_sched_part (csr_sched_part),
      .cal_time       (cal_time),
      .cal_locked     (cal_locked),
      .cal_sf_start   (cal_sf_start),
      .x0_valid       (x0_valid),
      .x0_sched       (x0_sched),
      .x0_plane       (x0_plane),
      .x0_ts          (x0_ts),
      .s3_write       (s3_arr & s3_accept),
      .rsm_free_valid (rsm_free_valid),
      .rsm_free_addr  (rsm_free_addr),
      .flush_free     (flush_free),
      .flush_addr     (flush_addr),
      .rel_arr_valid  (rel_arr_valid),
      .sched_full_drop(sched_full_drop),
      .arr_drop       (arr_drop),
      .w_req          (w_req),
      .w_go           (w_go),
      .w_addr         (w_addr),
      .w_pending_q    (w_pending_q),
      .alloc_addr     (alloc_addr),
      .alloc_any      (alloc_any),
      .rel_valid      (rel_valid),
      .rel_addr       (rel_addr),
      .rel_drop       (rel_drop),
      .rel_mismatch   (rel_mismatch),
      .rel_stepped    (rel_stepped),
      .double_free    (double_free),
      .chk_parity     (write_chk_parity),
      .chk_relcmp     (rel_chk_relcmp),
      .chk_tvec       (rel_chk_tvec)
  );

  // Cell memory and metadata, a scheduled read first, then the cell write
  assign rob_rd_ready = ~rel_valid & ~w_req;
  assign rd_take      = rsm_rd_valid & rob_rd_ready;

  rsf_rob_mem u_mem (
      .clk        (clk),
      .rst_n      (rst_n),
      .lat        (sm_latent),
      .rel_valid  (rel_valid),
      .rel_addr   (rel_addr),
      .w_go       (w_go),
      .w_addr     (w_addr),
      .w_hdr      (x0_hdr),
      .w_data     (x0_data),
      .rd_take    (rd_take),
      .rd_addr    (rsm_rd_addr),
      .check_read (check_read),
      .check_addr (check_addr),
      .check_load (check_load),
      .rd_valid   (rob_rd_valid),
      .sched_valid(rob_sched_valid),
      .cell_data  (cell_fixed),
      .cell_single(cell_single),
      .cell_double(cell_double),
      .meta_seq   (meta_seq),
      .meta_win   (meta_win),
      .meta_sop   (meta_sop),
      .meta_eop   (meta_eop),
      .meta_size  (meta_size),
      .meta_sched (meta_sched),
      .meta_single(meta_single),
      .meta_bad   (meta_bad),
      .meta_flag_q(meta_flag_q),
      .err        (mem_err)
  );

  assign rob_rd_data      = cell_fixed;
  assign rob_rd_uncorr    = cell_double;
  assign rob_sched_data   = cell_fixed;
  assign rob_sched_uncorr = cell_double;
  assign rob_sched_src    = meta_win[RSF_WIN_W-1:RSF_CLASS_W];
  assign rob_sched_class  = meta_win[RSF_CLASS_W-1:0];
  assign rob_sched_seq    = meta_seq;
  assign rob_sched_sop    = meta_sop;
  assign rob_sched_eop    = meta_eop;
  assign rob_sched_size   = meta_size;

  // Reorder table, release queue and descriptors
  assign s3_flush         = s3_valid & (s3_kind == KindFlush);

  rsf_rob_out u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .lat            (sm_latent),
      .tv_req         (sm_tv_req),
      .s3_write       (s3_arr & s3_accept),
      .s3_release     (s3_release),
      .s3_skip        (s3_skip),
      .s3_flush       (s3_flush),
      .s3_win         (s3_win),
      .s3_seq         (s3_seq),
      .s3_epoch       (s3_epoch),
      .alloc_addr     (alloc_addr),
      .flush_issue    (flush_issue),
      .flush_read_addr(flush_read_addr),
      .flush_read_q   (flush_read_q),
      .order_entry    (order_entry),
      .inflight       (inflight),
      .rel_allow      (rel_allow),
      .mem_busy       (rel_valid | w_go),
      .check_read     (check_read),
      .check_addr     (check_addr),
      .check_load     (check_load),
      .meta_seq       (meta_seq),
      .meta_win       (meta_win),
      .meta_sop       (meta_sop),
      .meta_eop       (meta_eop),
      .meta_size      (meta_size),
      .meta_sched     (meta_sched),
      .meta_single    (meta_single),
      .meta_bad       (meta_bad),
      .rsm_rel_ready  (rsm_rel_ready),
      .rob_rel_valid  (rob_rel_valid),
      .rob_rel_win    (rob_rel_win),
      .rob_rel_addr   (rob_rel_addr),
      .rob_rel_sop    (rob_rel_sop),
      .rob_rel_eop    (rob_rel_eop),
      .rob_rel_size   (rob_rel_size),
      .rob_rel_null   (rob_rel_null),
      .rob_rel_flush  (rob_rel_flush),
      .rob_rel_epoch  (rob_rel_epoch),
      .ecc_single     (out_single),
      .order_flag_q   (order_flag_q),
      .check_bad      (check_bad),
      .tv_err         (release_tv_err),
      .err            (out_err)
  );

  // Sync flush
  rsf_rob_flush u_flush (
      .clk          (clk),
      .rst_n        (rst_n),
      .lat          (sm_latent),
      .sync_done    (s3_valid & (s3_kind == KindSync)),
      .sync_win     (s3_win),
      .sync_row     (s3_flush_row),
      .port_busy    ((s3_arr & s3_accept) | s3_release | rel_arr_valid),
      .order_rdata  (order_entry),
      .owed_take    (owed_take),
      .owed_take_win(owed_win),
      .read_valid   (flush_issue),
      .read_addr    (flush_read_addr),
      .read_q       (flush_read_q),
      .free_valid   (flush_free),
      .free_addr    (flush_addr),
      .drop_valid   (flush_drop),
      .walk_done    (flush_done),
      .ack_valid    (rob_sync_ack_valid),
      .ack_win      (rob_sync_ack_win),
      .owed         (owed),
      .owed_valid   (owed_valid),
      .owed_win     (owed_win),
      .fsm_err      (flush_fsm_err),
      .err          (flush_err)
  );

  // Cells held from earlier epochs
  assign drain_d = drain_q + s3_drain_add - {{(DrainW - 1) {1'b0}}, s3_drain_dec} -
                   {{(DrainW - 1) {1'b0}}, flush_free};

  rsf_preg #(
      .WIDTH(DrainW)
  ) u_drain (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (drain_d),
      .q    (drain_q),
      .err  (drain_err)
  );


  assign rob_drain_cells = drain_q;
  assign rob_free_valid = s3_free_out;
  assign rob_free_win = s3_win;
  assign rob_free_seq = s3_freed;
  assign rob_free_epoch = s3_epoch;

  // Drops and events, one cycle after the decision
  assign drop_d[RSF_DROP_ROB_UNSYNCED-RSF_DROP_ROB_UNSYNCED] = s3_arr & s3_arr_result[2];
  assign drop_d[RSF_DROP_ROB_WINDOW-RSF_DROP_ROB_UNSYNCED] = s3_arr & s3_arr_result[1];
  assign drop_d[RSF_DROP_ROB_DUPLICATE-RSF_DROP_ROB_UNSYNCED] = s3_arr & s3_arr_result[0];
  assign drop_d[RSF_DROP_ROB_RESYNC-RSF_DROP_ROB_UNSYNCED] = flush_drop;
  assign drop_d[RSF_DROP_SCHED_LATE-RSF_DROP_ROB_UNSYNCED] = arr_drop[0] | (rel_drop & rel_stepped);
  assign drop_d[RSF_DROP_SCHED_CLOSE-RSF_DROP_ROB_UNSYNCED] = arr_drop[1];
  assign drop_d[RSF_DROP_SCHED_FAR-RSF_DROP_ROB_UNSYNCED] = arr_drop[2];
  assign drop_d[RSF_DROP_SCHED_PART_FULL-RSF_DROP_ROB_UNSYNCED] = arr_drop[3] | sched_full_drop;
  assign drop_d[RSF_DROP_SCHED_ORDER-RSF_DROP_ROB_UNSYNCED] = arr_drop[4];
  assign drop_d[RSF_DROP_SCHED_UNLOCKED-RSF_DROP_ROB_UNSYNCED] = arr_drop[5];
  assign drop_d[RSF_DROP_SCHED_MISMATCH-RSF_DROP_ROB_UNSYNCED] = rel_drop & rel_mismatch;

  // An arrival and a release queue head can drop a cell for the same reason
  // in one cycle, and the counter then takes two
  assign twice_d = {arr_drop[3] & sched_full_drop, arr_drop[0] & rel_drop & rel_stepped};

  assign corr_d = (rob_rd_valid & cell_single) | out_single | pipe_single | loss_single;

  rsf_preg #(
      .WIDTH(RSF_ROB_NDROP + 3)
  ) u_events (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({drop_d, corr_d, twice_d}),
      .q    ({drop_q, corr_q, twice_q}),
      .err  (event_err)
  );


  assign rob_drop_evt = drop_q;
  assign rob_drop_twice = ({{(RSF_ROB_NDROP - 1) {1'b0}}, twice_q[0]} <<
                           (RSF_DROP_SCHED_LATE - RSF_DROP_ROB_UNSYNCED)) |
                          ({{(RSF_ROB_NDROP - 1) {1'b0}}, twice_q[1]} <<
                           (RSF_DROP_SCHED_PART_FULL - RSF_DROP_ROB_UNSYNCED));
  assign rob_ecc_corr_evt = corr_q;

  assign rob_chk[RSF_CHK_PARITY] = (|mem_err) | out_err | (|in_err) | flush_err | drain_err | event_err | pipe_err |
                                   loss_err | write_chk_parity | double_free | check_bad;
  assign rob_chk[RSF_CHK_FSM] = flush_fsm_err;
  assign rob_chk[RSF_CHK_TVEC] = pipe_tv_err | loss_tv_err | release_tv_err | rel_chk_tvec;
  assign rob_chk[RSF_CHK_RELCMP] = rel_chk_relcmp | (rel_drop & rel_mismatch);
  assign rob_chk[RSF_CHK_ECC1] = corr_q;
  assign rob_chk[RSF_CHK_ECC2] = pipe_double_q | loss_double_q | order_flag_q | meta_flag_q;
  assign rob_chk[RSF_CHK_CRC] = 1'b0;

  // The plane-order result is used as a whole and the kill needs no action here
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_rob = ^{
    sm_kill,
    crd_peer_upd_rx_mask,
    query_decidable,
    s3_skip_plane,
    x0_seq[RSF_SEQ_W-1:OffsetW]
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
