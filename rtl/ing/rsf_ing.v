// Host ingress: segments packets into 64-byte cells, keeps them in the
// 2,048-cell buffer and queues whole packets on 64 VOQs kept as linked lists
// in the link RAM. rsf_ing_rx assembles cells and checks packets, and the
// write stage here stores cells at spares from rsf_ing_link and appends or
// drops the packet chain at its end. Pops go through rsf_ing_pop and the VOQ
// pipeline, and rsf_ing_flush steps queues of lost or removed destinations.
module rsf_ing (
    clk,
    rst_n,
    s_axis_tdata,
    s_axis_tkeep,
    s_axis_tlast,
    s_axis_tdest,
    s_axis_tuser,
    s_axis_tvalid,
    s_axis_tready,
    csr_enable,
    csr_ep_id,
    csr_ep_count,
    csr_peer_en,
    csr_class_mode,
    csr_voq_cap,
    cal_locked,
    crd_peer_lost,
    crd_upd_ready,
    crd_voq_flush_wait,
    spr_pop_valid,
    spr_pop_voq,
    spr_pop_tag,
    spr_go_valid,
    spr_go_voq,
    crd_go_done,
    crd_go_ok,
    ing_voq_upd_valid,
    ing_voq_upd_voq,
    ing_voq_upd_cells,
    ing_voq_upd_head_len,
    ing_voq_upd_head_sched,
    ing_voq_upd_head_new,
    ing_voq_upd_next_len,
    ing_voq_upd_flush_sop,
    ing_voq_nonempty,
    ing_voq_sched,
    ing_cell_valid,
    ing_cell_tag,
    ing_cell_data,
    ing_cell_sop,
    ing_cell_eop,
    ing_cell_size,
    ing_cell_uncorr,
    ing_drop_evt,
    ing_pkt_in_evt,
    ing_ecc_corr_evt,
    ing_chk,
    sm_kill,
    sm_latent,
    sm_tv_req
);

  `include "rsf_params.vh"
  `include "rsf_cell.vh"
  `include "rsf_drop.vh"
  `include "rsf_fsm_codes.vh"

  input wire clk;
  input wire rst_n;

  input wire [RSF_AXIS_W-1:0] s_axis_tdata;
  input wire [RSF_AXIS_KEEP_W-1:0] s_axis_tkeep;
  input wire s_axis_tlast;
  input wire [RSF_EP_W-1:0] s_axis_tdest;
  input wire [RSF_CLASS_W-1:0] s_axis_tuser;
  input wire s_axis_tvalid;
  output wire s_axis_tready;

  input wire csr_enable;
  input wire [RSF_EP_W-1:0] csr_ep_id;
  input wire [RSF_EPCNT_W-1:0] csr_ep_count;
  input wire [RSF_NUM_EP-1:0] csr_peer_en;
  input wire [RSF_NUM_CLASSES*RSF_MODE_W-1:0] csr_class_mode;
  input wire [RSF_VOQ_CNT_W-1:0] csr_voq_cap;
  input wire cal_locked;
  input wire [RSF_NUM_EP-1:0] crd_peer_lost;
  input wire crd_upd_ready;
  input wire [RSF_NUM_VOQ-1:0] crd_voq_flush_wait;

  input wire spr_pop_valid;
  input wire [RSF_VOQ_W-1:0] spr_pop_voq;
  input wire [RSF_PLANE_W-1:0] spr_pop_tag;
  input wire spr_go_valid;
  input wire [RSF_VOQ_W-1:0] spr_go_voq;
  input wire crd_go_done;
  input wire crd_go_ok;

  output wire ing_voq_upd_valid;
  output wire [RSF_VOQ_W-1:0] ing_voq_upd_voq;
  output wire [RSF_VOQ_CNT_W-1:0] ing_voq_upd_cells;
  output wire [RSF_SIZE_W-1:0] ing_voq_upd_head_len;
  output wire ing_voq_upd_head_sched;
  output wire ing_voq_upd_head_new;
  output wire [RSF_SIZE_W-1:0] ing_voq_upd_next_len;
  output wire ing_voq_upd_flush_sop;
  output wire [RSF_NUM_VOQ-1:0] ing_voq_nonempty;
  output wire [RSF_NUM_VOQ-1:0] ing_voq_sched;
  output wire ing_cell_valid;
  output wire [RSF_PLANE_W-1:0] ing_cell_tag;
  output wire [RSF_CELL_BITS-1:0] ing_cell_data;
  output wire ing_cell_sop;
  output wire ing_cell_eop;
  output wire [RSF_SIZE_W-1:0] ing_cell_size;
  output wire ing_cell_uncorr;
  output wire [RSF_ING_NDROP-1:0] ing_drop_evt;
  output wire ing_pkt_in_evt;
  output wire ing_ecc_corr_evt;
  output wire [RSF_CHK_W-1:0] ing_chk;

  input wire sm_kill;
  input wire sm_latent;
  // No checked comparator or adder in this unit, so the test request is unused
  /* verilator lint_off UNUSEDSIGNAL */
  input wire sm_tv_req;
  /* verilator lint_on UNUSEDSIGNAL */

  localparam integer ReasonW = 3;
  localparam integer CellCntW = 6;
  localparam integer FlushOwedW = 8;
  localparam integer OwedW = 2;
  localparam integer SpareCntW = 2;
  localparam [SpareCntW-1:0] SparesFull = 2;
  localparam integer LastCellIndex = RSF_CBUF_CELLS - 1;
  localparam [RSF_CBUF_AW-1:0] LastCell = LastCellIndex[RSF_CBUF_AW-1:0];
  localparam [OwedW-1:0] OwedMax = {OwedW{1'b1}};

  // Init, run and error states
  localparam [RSF_FSM_W-1:0] StInit = RSF_FSM_S1;
  localparam [RSF_FSM_W-1:0] StRun = RSF_FSM_S2;
  localparam [RSF_FSM_W-1:0] StError = RSF_FSM_S3;

  wire [RSF_FSM_W-1:0] fsm_q;
  reg [RSF_FSM_W-1:0] fsm_d;
  wire [RSF_CBUF_AW-1:0] init_index_q;
  wire init_done;
  wire in_init;
  wire run;
  wire fsm_bad;
  wire fsm_perr;
  wire init_perr;

  assign in_init   = fsm_q == StInit;
  assign run       = fsm_q == StRun;
  assign init_done = init_index_q == LastCell;

  always @* begin
    case (fsm_q)
      StInit:  fsm_d = init_done ? StRun : StInit;
      StRun:   fsm_d = StRun;
      StError: fsm_d = StError;
      default: fsm_d = StError;
    endcase
  end

  assign fsm_bad = !in_init & !run;

  rsf_preg #(
      .WIDTH      (RSF_FSM_W),
      .RESET_VALUE(StInit)
  ) u_fsm (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (fsm_d),
      .q    (fsm_q),
      .err  (fsm_perr)
  );

  rsf_preg #(
      .WIDTH(RSF_CBUF_AW)
  ) u_init_index (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (in_init),
      .d    (init_index_q + 1'b1),
      .q    (init_index_q),
      .err  (init_perr)
  );

  // Pop and flush step, first stage
  wire pop;
  wire [RSF_CBUF_AW-1:0] pop_head;
  wire [RSF_CBUF_AW-1:0] flush_head;
  wire flush_allow;
  wire flush_go;
  wire step_sop;
  wire step_eop;
  wire [RSF_SIZE_W-1:0] step_size;
  wire flush_s1;
  wire table_bad;

  assign pop = spr_pop_valid;

  // Free list and link RAM
  wire [RSF_CBUF_AW-1:0] spare0_q;
  wire [SpareCntW-1:0] spare_count_q;
  wire [RSF_VOQ_CNT_W-1:0] free_cells;
  wire [RSF_CBUF_AW-1:0] link_next;
  wire [RSF_SIZE_W-1:0] link_len;
  wire [RSF_SIZE_W-1:0] link_bytes;
  wire link_sched;
  wire link_single;
  wire link_double;
  wire link_bad;
  wire link_perr;
  wire peek_want;
  wire [RSF_CBUF_AW-1:0] peek_addr;
  wire peek_read;

  // Write stage
  wire ent_valid;
  wire ent_store;
  wire ent_last;
  wire ent_good;
  wire [ReasonW-1:0] ent_reason;
  wire [CellCntW-1:0] ent_cells;
  wire [RSF_VOQ_W-1:0] ent_voq;
  wire [RSF_SIZE_W-1:0] ent_bytes;
  wire ent_sched;
  wire [RSF_CELL_BITS-1:0] ent_data;
  wire rx_perr;

  localparam integer ChainHeadLo = 0;
  localparam integer ChainTailLo = ChainHeadLo + RSF_CBUF_AW;
  localparam integer ChainLenLo = ChainTailLo + RSF_CBUF_AW;
  localparam integer ChainW = ChainLenLo + CellCntW;

  wire [ChainW-1:0] chain_q;
  reg [ChainW-1:0] chain_d;
  wire chain_perr;
  wire [RSF_CBUF_AW-1:0] chain_head_q;
  wire [RSF_CBUF_AW-1:0] chain_tail_q;
  wire [CellCntW-1:0] chain_len_q;

  assign chain_head_q = chain_q[ChainHeadLo+:RSF_CBUF_AW];
  assign chain_tail_q = chain_q[ChainTailLo+:RSF_CBUF_AW];
  assign chain_len_q  = chain_q[ChainLenLo+:CellCntW];

  wire spares_ok;
  wire ws_fire;
  wire ws_store;
  wire ws_link;
  wire ws_end;
  wire ws_append;
  wire ws_drop;
  wire [RSF_CBUF_AW-1:0] pkt_head;
  wire [RSF_CBUF_AW-1:0] pkt_tail;
  wire [CellCntW-1:0] pkt_len;
  wire app_empty;
  wire [RSF_CBUF_AW-1:0] app_old_tail;

  // A cell that is not the last of its packet links to the next spare at
  // once, so the last cell needs only one link write for the append.
  assign spares_ok = !ent_store | (ent_last ? (spare_count_q != {SpareCntW{1'b0}})
                                            : (spare_count_q == SparesFull));
  assign ws_fire = run & ent_valid & !pop & spares_ok;
  assign flush_allow = run & !pop & !ws_fire & crd_upd_ready;
  assign ws_store = ws_fire & ent_store;
  assign ws_link = ws_store & !ent_last;
  assign ws_end = ws_fire & ent_last;
  assign ws_append = ws_end & ent_good;
  assign ws_drop = ws_end & !ent_good & (pkt_len != {CellCntW{1'b0}});

  assign pkt_head = (chain_len_q == {CellCntW{1'b0}}) ? spare0_q : chain_head_q;
  assign pkt_tail = ent_store ? spare0_q : chain_tail_q;
  assign pkt_len = chain_len_q + {{(CellCntW - 1) {1'b0}}, ent_store};

  always @* begin
    chain_d = chain_q;
    if (ws_store) begin
      chain_d[ChainHeadLo+:RSF_CBUF_AW] = pkt_head;
      chain_d[ChainTailLo+:RSF_CBUF_AW] = spare0_q;
      chain_d[ChainLenLo+:CellCntW]     = pkt_len;
    end
    if (ws_end) begin
      chain_d[ChainLenLo+:CellCntW] = {CellCntW{1'b0}};
    end
  end

  rsf_preg #(
      .WIDTH(ChainW)
  ) u_chain (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (chain_d),
      .q    (chain_q),
      .err  (chain_perr)
  );

  rsf_ing_link u_link (
      .clk          (clk),
      .rst_n        (rst_n),
      .lat          (sm_latent),
      .run          (run),
      .in_init      (in_init),
      .init_index   (init_index_q),
      .pop          (pop),
      .flush_go     (flush_go),
      .pop_head     (pop_head),
      .flush_head   (flush_head),
      .peek_want    (peek_want),
      .peek_addr    (peek_addr),
      .peek_read    (peek_read),
      .ws_store     (ws_store),
      .ws_link      (ws_link),
      .ws_append    (ws_append),
      .ws_drop      (ws_drop),
      .app_empty    (app_empty),
      .app_old_tail (app_old_tail),
      .pkt_head     (pkt_head),
      .pkt_tail     (pkt_tail),
      .pkt_len      (pkt_len),
      .ent_bytes    (ent_bytes),
      .ent_sched    (ent_sched),
      .spare0_q     (spare0_q),
      .spare_count_q(spare_count_q),
      .free_cells   (free_cells),
      .link_next    (link_next),
      .link_len     (link_len),
      .link_bytes   (link_bytes),
      .link_sched   (link_sched),
      .link_single  (link_single),
      .link_double  (link_double),
      .link_bad     (link_bad),
      .err          (link_perr)
  );

  // Cell buffer and pop stages
  wire cell_single;
  wire uncorr_now;
  wire pop_perr;

  rsf_ing_pop u_pop (
      .clk        (clk),
      .rst_n      (rst_n),
      .lat        (sm_latent),
      .pop        (pop),
      .pop_tag    (spr_pop_tag),
      .pop_head   (pop_head),
      .ws_store   (ws_store),
      .store_addr (spare0_q),
      .ent_data   (ent_data),
      .step_sop   (step_sop),
      .step_eop   (step_eop),
      .step_size  (step_size),
      .link_single(link_single),
      .link_double(link_double),
      .cell_single(cell_single),
      .uncorr_now (uncorr_now),
      .cell_valid (ing_cell_valid),
      .cell_tag   (ing_cell_tag),
      .cell_data  (ing_cell_data),
      .cell_sop   (ing_cell_sop),
      .cell_eop   (ing_cell_eop),
      .cell_size  (ing_cell_size),
      .cell_uncorr(ing_cell_uncorr),
      .err        (pop_perr)
  );

  // A disable drops every packet that was started or charged: rsf_spr
  // forgets them and rsf_crd unsyncs their flows, so their heads are flushed
  // to the EOP. Pops and go answers of the old life end one cycle after
  // ENABLE falls and those of the new one start several cycles after it
  // rises, so the window runs to three cycles after the enable.
  wire [2:0] enable_q;
  wire enable_perr;
  wire drop_busy;

  rsf_preg #(
      .WIDTH(3)
  ) u_enable (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({enable_q[1:0], csr_enable}),
      .q    (enable_q),
      .err  (enable_perr)
  );

  assign drop_busy = !(csr_enable & (&enable_q));

  // Queues. An uncorrectable next pointer still moves the head, so the rest
  // of that queue is lost and only the ECC2 flag tells.
  wire voq_perr;
  wire flush_perr;
  wire [RSF_VOQ_W-1:0] flush_voq;
  wire [RSF_NUM_VOQ-1:0] voq_busy;
  wire [RSF_NUM_VOQ-1:0] voq_flushing;
  wire go_granted;
  wire [RSF_VOQ_W-1:0] go_grant_voq;
  wire [RSF_VOQ_W-1:0] look_head_voq;
  wire [RSF_VOQ_CNT_W-1:0] look_head_cells;
  wire [RSF_VOQ_W-1:0] look_cur_voq;
  wire [RSF_VOQ_CNT_W-1:0] look_cur_cells;

  rsf_ing_voq u_voq (
      .clk            (clk),
      .rst_n          (rst_n),
      .lat            (sm_latent),
      .init           (in_init),
      .init_index     (init_index_q[RSF_VOQ_W-1:0]),
      .pop_valid      (pop),
      .pop_voq        (spr_pop_voq),
      .pop_head       (pop_head),
      .flush_head     (flush_head),
      .flush_go       (flush_go),
      .flush_voq      (flush_voq),
      .s1_sop         (step_sop),
      .s1_eop         (step_eop),
      .s1_size        (step_size),
      .s1_flush       (flush_s1),
      .link_next      (link_next),
      .link_len       (link_len),
      .link_bytes     (link_bytes),
      .link_sched     (link_sched),
      .link_bad       (link_bad),
      .peek_want      (peek_want),
      .peek_addr      (peek_addr),
      .peek_read      (peek_read),
      .app_pending    (ent_valid & ent_last),
      .app_valid      (ws_append),
      .app_voq        (ent_voq),
      .app_head       (pkt_head),
      .app_tail       (pkt_tail),
      .app_len        (pkt_len),
      .app_bytes      (ent_bytes),
      .app_sched      (ent_sched),
      .app_empty      (app_empty),
      .app_old_tail   (app_old_tail),
      .look_head_voq  (look_head_voq),
      .look_head_cells(look_head_cells),
      .look_cur_voq   (look_cur_voq),
      .look_cur_cells (look_cur_cells),
      .go_granted     (go_granted),
      .go_grant_voq   (go_grant_voq),
      .drop_busy      (drop_busy),
      .upd_valid      (ing_voq_upd_valid),
      .upd_voq        (ing_voq_upd_voq),
      .upd_cells      (ing_voq_upd_cells),
      .upd_head_len   (ing_voq_upd_head_len),
      .upd_head_sched (ing_voq_upd_head_sched),
      .upd_head_new   (ing_voq_upd_head_new),
      .upd_next_len   (ing_voq_upd_next_len),
      .upd_flush_sop  (ing_voq_upd_flush_sop),
      .voq_nonempty   (ing_voq_nonempty),
      .voq_sched      (ing_voq_sched),
      .busy           (voq_busy),
      .flushing       (voq_flushing),
      .table_bad      (table_bad),
      .err            (voq_perr)
  );

  rsf_ing_flush u_flush (
      .clk          (clk),
      .rst_n        (rst_n),
      .lat          (sm_latent),
      .flush_allow  (flush_allow),
      .app_pending  (ent_valid & ent_last),
      .csr_ep_count (csr_ep_count),
      .peer_lost    (crd_peer_lost),
      .go_valid     (spr_go_valid),
      .go_voq       (spr_go_voq),
      .go_done      (crd_go_done),
      .go_ok        (crd_go_ok),
      .voq_nonempty (ing_voq_nonempty),
      .voq_sched    (ing_voq_sched),
      .busy         (voq_busy),
      .flushing     (voq_flushing),
      .upd_valid    (ing_voq_upd_valid),
      .upd_voq      (ing_voq_upd_voq),
      .upd_flush_sop(ing_voq_upd_flush_sop),
      .sop_wait     (crd_voq_flush_wait),
      .go_granted   (go_granted),
      .go_grant_voq (go_grant_voq),
      .flush_go     (flush_go),
      .flush_voq    (flush_voq),
      .err          (flush_perr)
  );

  // Host side
  rsf_ing_rx u_rx (
      .clk            (clk),
      .rst_n          (rst_n),
      .lat            (sm_latent),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tkeep   (s_axis_tkeep),
      .s_axis_tlast   (s_axis_tlast),
      .s_axis_tdest   (s_axis_tdest),
      .s_axis_tuser   (s_axis_tuser),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .port_open      (run & csr_enable & !sm_kill),
      .hold           (!run | sm_kill),
      .csr_ep_id      (csr_ep_id),
      .csr_ep_count   (csr_ep_count),
      .csr_peer_en    (csr_peer_en),
      .csr_class_mode (csr_class_mode),
      .csr_voq_cap    (csr_voq_cap),
      .cal_locked     (cal_locked),
      .peer_lost      (crd_peer_lost),
      .look_head_voq  (look_head_voq),
      .look_head_cells(look_head_cells),
      .look_cur_voq   (look_cur_voq),
      .look_cur_cells (look_cur_cells),
      .free_cells     (free_cells),
      .take           (ws_fire),
      .ent_valid      (ent_valid),
      .ent_store      (ent_store),
      .ent_last       (ent_last),
      .ent_good       (ent_good),
      .ent_reason     (ent_reason),
      .ent_cells      (ent_cells),
      .ent_voq        (ent_voq),
      .ent_bytes      (ent_bytes),
      .ent_sched      (ent_sched),
      .ent_data       (ent_data),
      .err            (rx_perr)
  );

  // Corrected errors, owed pulses when two land in one cycle
  wire [OwedW-1:0] owed_q;
  reg [OwedW-1:0] owed_d;
  wire owed_perr;
  wire [OwedW:0] owed_sum;
  wire corr_evt;

  // At most one link word is read per cycle, so one single-bit flag covers
  // pops, flush steps and allocations. It is counted a cycle late to keep
  // the owed count off the link RAM decoder.
  wire link_single_q;
  wire link_single_perr;

  rsf_preg #(
      .WIDTH(1)
  ) u_link_single (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (link_single),
      .q    (link_single_q),
      .err  (link_single_perr)
  );

  assign owed_sum = {1'b0, owed_q} + {{OwedW{1'b0}}, cell_single} + {{OwedW{1'b0}}, link_single_q};
  assign corr_evt = owed_sum != {(OwedW + 1) {1'b0}};

  always @* begin
    if (!corr_evt) begin
      owed_d = {OwedW{1'b0}};
    end else if (owed_sum - 1'b1 > {1'b0, OwedMax}) begin
      owed_d = OwedMax;
    end else begin
      owed_d = owed_sum[OwedW-1:0] - 1'b1;
    end
  end

  rsf_preg #(
      .WIDTH(OwedW)
  ) u_owed (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (owed_d),
      .q    (owed_q),
      .err  (owed_perr)
  );

  // Flushed cells, one count per cell. A packet dropped at the write stage
  // for a lost peer owes all of its cells at once.
  wire [FlushOwedW-1:0] flush_owed_q;
  wire [FlushOwedW:0] flush_owed_sum;
  wire flush_owed_perr;
  wire flush_evt;
  wire ingress_flush;

  assign ingress_flush = ws_end & !ent_good & (ent_reason == RSF_DROP_ING_FLUSH[ReasonW-1:0]);
  assign flush_owed_sum = {1'b0, flush_owed_q}
      + {{FlushOwedW{1'b0}}, flush_s1}
      + (ingress_flush ? {{(FlushOwedW + 1 - CellCntW) {1'b0}}, ent_cells}
                       : {(FlushOwedW + 1) {1'b0}});
  assign flush_evt = flush_owed_sum != {(FlushOwedW + 1) {1'b0}};

  rsf_preg #(
      .WIDTH(FlushOwedW)
  ) u_flush_owed (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (flush_evt ? flush_owed_sum[FlushOwedW-1:0] - 1'b1 : {FlushOwedW{1'b0}}),
      .q    (flush_owed_q),
      .err  (flush_owed_perr)
  );

  // Events, from flops
  reg [RSF_ING_NDROP-1:0] drop_now;
  integer reason_index;

  always @* begin
    for (reason_index = 0; reason_index < RSF_ING_NDROP; reason_index = reason_index + 1) begin
      if (reason_index == RSF_DROP_ING_UNCORR) begin
        drop_now[reason_index] = uncorr_now;
      end else if (reason_index == RSF_DROP_ING_FLUSH) begin
        drop_now[reason_index] = flush_evt;
      end else begin
        drop_now[reason_index] = ws_end & !ent_good & (ent_reason == reason_index[ReasonW-1:0]);
      end
    end
  end

  localparam integer EvtW = RSF_ING_NDROP + 2;
  wire [EvtW-1:0] evt_q;
  wire evt_perr;
  wire link_double_q;
  wire table_bad_q;
  wire ram_chk_perr;

  rsf_preg #(
      .WIDTH(EvtW)
  ) u_evt (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({corr_evt, ws_append, drop_now}),
      .q    (evt_q),
      .err  (evt_perr)
  );

  // RAM checks in a register of their own, straight from the decoders
  rsf_preg #(
      .WIDTH(2)
  ) u_ram_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({table_bad, link_double}),
      .q    ({table_bad_q, link_double_q}),
      .err  (ram_chk_perr)
  );

  assign ing_drop_evt = evt_q[RSF_ING_NDROP-1:0];
  assign ing_pkt_in_evt = evt_q[RSF_ING_NDROP];
  assign ing_ecc_corr_evt = evt_q[RSF_ING_NDROP+1];

  // Checker flags. Register parity and FSM checks stay combinational on
  // their flops because rsf_sm registers them once more within its 2-cycle
  // budget. RAM checks go from the raw macro output into a flop.
  assign ing_chk[RSF_CHK_PARITY] = table_bad_q | fsm_perr | init_perr | chain_perr | link_perr
      | voq_perr | flush_perr | rx_perr | pop_perr | owed_perr | flush_owed_perr | evt_perr
      | link_single_perr | ram_chk_perr | enable_perr;
  assign ing_chk[RSF_CHK_FSM] = fsm_bad;
  assign ing_chk[RSF_CHK_TVEC] = 1'b0;
  assign ing_chk[RSF_CHK_RELCMP] = 1'b0;
  assign ing_chk[RSF_CHK_ECC1] = ing_ecc_corr_evt;
  assign ing_chk[RSF_CHK_ECC2] = link_double_q;
  assign ing_chk[RSF_CHK_CRC] = 1'b0;

endmodule
