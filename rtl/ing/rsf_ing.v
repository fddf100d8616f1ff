// Host ingress: segments packets into 64-byte cells, keeps them in the
// 2,048-cell buffer and queues whole packets on 64 VOQs kept as linked lists
// in the link RAM, next to a linked free list. rsf_ing_rx assembles cells and
// checks packets, the write stage here stores cells and appends or drops the
// packet chain at its end, and pops from rsf_spr read a cell back through a
// three-stage pipeline with SECDED correction. Queues of lost or removed
// destinations are flushed one cell per step through the pop path.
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
  localparam integer SpareCntW = 2;
  localparam integer OwedW = 2;
  localparam integer CheckW = 8;
  localparam integer CbufCheckW = RSF_ECC_LANES * CheckW;
  localparam integer SecdedW = 64;
  localparam integer LenM1W = 5;
  localparam integer LastCellIndex = RSF_CBUF_CELLS - 1;
  localparam [RSF_CBUF_AW-1:0] LastCell = LastCellIndex[RSF_CBUF_AW-1:0];
  localparam [RSF_VOQ_CNT_W-1:0] AllCells = RSF_CBUF_CELLS[RSF_VOQ_CNT_W-1:0];
  localparam [SpareCntW-1:0] SparesFull = 2;
  localparam [SpareCntW-1:0] SpareOne = 1;
  localparam [RSF_VOQ_CNT_W-1:0] AllocMinFree = 2;
  localparam [OwedW-1:0] OwedMax = {OwedW{1'b1}};

  // Link word, low bits first: next pointer, the descriptor of the packet
  // that starts at next (written only into a packet's last cell), one zero
  // bit and 8 check bits.
  // The Hsiao (72,64) code runs on the word zero-extended to 64 bits, and a
  // correction that lands in the zero bits is reported as uncorrectable.
  localparam integer LinkNextLo = 0;
  localparam integer LinkLenLo = LinkNextLo + RSF_CBUF_AW;
  localparam integer LinkBytesLo = LinkLenLo + LenM1W;
  localparam integer LinkSched = LinkBytesLo + RSF_SIZE_W;
  localparam integer LinkDescW = LinkSched + 1;
  localparam integer LinkDataW = RSF_LINK_W - CheckW;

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

  // Free list and spare cells
  localparam integer FreeHeadLo = 0;
  localparam integer FreeTailLo = FreeHeadLo + RSF_CBUF_AW;
  localparam integer FreeCountLo = FreeTailLo + RSF_CBUF_AW;
  localparam integer AllocBusy = FreeCountLo + RSF_VOQ_CNT_W;
  localparam integer Spare0Lo = AllocBusy + 1;
  localparam integer Spare1Lo = Spare0Lo + RSF_CBUF_AW;
  localparam integer SpareCntLo = Spare1Lo + RSF_CBUF_AW;
  localparam integer FreeW = SpareCntLo + SpareCntW;
  localparam [FreeW-1:0] FreeReset = {
    {SpareCntW{1'b0}},
    {RSF_CBUF_AW{1'b0}},
    {RSF_CBUF_AW{1'b0}},
    1'b0,
    AllCells,
    LastCell,
    {RSF_CBUF_AW{1'b0}}
  };

  wire [FreeW-1:0] free_q;
  reg [FreeW-1:0] free_d;
  wire free_perr;
  wire [RSF_CBUF_AW-1:0] free_head_q;
  wire [RSF_CBUF_AW-1:0] free_tail_q;
  wire [RSF_VOQ_CNT_W-1:0] free_count_q;
  wire alloc_busy_q;
  wire [RSF_CBUF_AW-1:0] spare0_q;
  wire [RSF_CBUF_AW-1:0] spare1_q;
  wire [SpareCntW-1:0] spare_count_q;
  wire [RSF_VOQ_CNT_W-1:0] free_cells;

  assign free_head_q = free_q[FreeHeadLo+:RSF_CBUF_AW];
  assign free_tail_q = free_q[FreeTailLo+:RSF_CBUF_AW];
  assign free_count_q = free_q[FreeCountLo+:RSF_VOQ_CNT_W];
  assign alloc_busy_q = free_q[AllocBusy];
  assign spare0_q = free_q[Spare0Lo+:RSF_CBUF_AW];
  assign spare1_q = free_q[Spare1Lo+:RSF_CBUF_AW];
  assign spare_count_q = free_q[SpareCntLo+:SpareCntW];
  assign free_cells    = free_count_q + {{(RSF_VOQ_CNT_W - SpareCntW) {1'b0}}, spare_count_q}
      + {{(RSF_VOQ_CNT_W - 1) {1'b0}}, alloc_busy_q};

  // Link RAM port A read decode, shared by pops and allocations
  wire [RSF_LINK_W-1:0] link_rdata;
  wire [SecdedW-1:0] link_fixed;
  wire link_single_raw;
  wire link_double_raw;
  wire link_junk;
  wire link_read_q;
  wire link_single;
  wire link_double;
  wire [RSF_CBUF_AW-1:0] link_next;
  wire [LenM1W-1:0] link_len;
  wire [RSF_SIZE_W-1:0] link_bytes;
  wire link_sched;

  rsf_secded_dec u_link_dec (
      .data      ({{(SecdedW - LinkDataW) {1'b0}}, link_rdata[LinkDataW-1:0]}),
      .check     (link_rdata[RSF_LINK_W-1-:CheckW]),
      .data_out  (link_fixed),
      .err_single(link_single_raw),
      .err_double(link_double_raw)
  );

  assign link_junk   = |link_fixed[SecdedW-1:LinkDescW];
  assign link_single = link_read_q & link_single_raw & !link_junk;
  assign link_double = link_read_q & (link_double_raw | link_junk);
  assign link_next   = link_fixed[LinkNextLo+:RSF_CBUF_AW];
  assign link_len    = link_fixed[LinkLenLo+:LenM1W];
  assign link_bytes  = link_fixed[LinkBytesLo+:RSF_SIZE_W];
  assign link_sched  = link_fixed[LinkSched];

  // Pop and flush step, first stage
  wire pop;
  wire [RSF_CBUF_AW-1:0] pop_head;
  wire flush_allow;
  wire flush_go;
  wire [RSF_CBUF_AW-1:0] flush_head;
  wire step_sop;
  wire step_eop;
  wire [RSF_SIZE_W-1:0] step_size;
  wire flush_s1;
  wire table_bad;

  assign pop = spr_pop_valid;

  // Pipeline control, stage 1 to 3
  localparam integer PipeValid = 0;
  localparam integer PipeTagLo = 1;
  localparam integer PipeSop = PipeTagLo + RSF_PLANE_W;
  localparam integer PipeEop = PipeSop + 1;
  localparam integer PipeSizeLo = PipeEop + 1;
  localparam integer PipeSingle = PipeSizeLo + RSF_SIZE_W;
  localparam integer PipeDouble = PipeSingle + 1;
  localparam integer PipeW = PipeDouble + 1;

  wire [PipeW-1:0] pipe_s1_q;
  reg [PipeW-1:0] pipe_s1_d;
  wire [PipeW-1:0] pipe_s2_q;
  reg [PipeW-1:0] pipe_s2_d;
  wire [PipeW-1:0] pipe_s3_q;
  reg [PipeW-1:0] pipe_s3_d;
  wire s1_perr;
  wire s2_perr;
  wire s3_perr;
  wire s1_valid;
  wire s2_valid;

  assign s1_valid = pipe_s1_q[PipeValid];
  assign s2_valid = pipe_s2_q[PipeValid];

  always @* begin
    pipe_s1_d = {PipeW{1'b0}};
    pipe_s1_d[PipeValid] = pop;
    pipe_s1_d[PipeTagLo+:RSF_PLANE_W] = spr_pop_tag;
  end

  // The cell's place in its packet comes from the VOQ table one cycle on
  always @* begin
    pipe_s2_d = pipe_s1_q;
    pipe_s2_d[PipeSop] = step_sop;
    pipe_s2_d[PipeEop] = step_eop;
    pipe_s2_d[PipeSizeLo+:RSF_SIZE_W] = step_size;
    pipe_s2_d[PipeSingle] = s1_valid & link_single;
    pipe_s2_d[PipeDouble] = s1_valid & link_double;
  end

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
  assign flush_allow = run & !pop & !ws_fire;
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

  // Allocation reads the head's link word. Back-to-back reads take the next
  // address straight from the decoder, because one read every other cycle
  // cannot keep up with 65-byte packets while pops hold the port. The list
  // never gives out its last cell, so a read never meets an append's write.
  wire alloc_issue;
  wire alloc_done;
  wire alloc_room;
  wire [RSF_CBUF_AW-1:0] alloc_addr;

  assign alloc_done = alloc_busy_q;
  assign alloc_room = alloc_done ? ((spare_count_q == {SpareCntW{1'b0}})
                                    | ((spare_count_q == SpareOne) & ws_store))
                                 : (spare_count_q != SparesFull);
  assign alloc_issue = run & !pop & !flush_go & alloc_room & (free_count_q >= AllocMinFree);
  assign alloc_addr = alloc_done ? link_next : free_head_q;

  always @* begin
    free_d = free_q;

    free_d[AllocBusy] = alloc_issue;

    if (alloc_done) begin
      free_d[FreeHeadLo+:RSF_CBUF_AW] = link_next;
    end

    if (pop) begin
      free_d[FreeTailLo+:RSF_CBUF_AW] = pop_head;
    end else if (flush_go) begin
      free_d[FreeTailLo+:RSF_CBUF_AW] = flush_head;
    end else if (ws_drop) begin
      free_d[FreeTailLo+:RSF_CBUF_AW] = pkt_tail;
    end

    free_d[FreeCountLo+:RSF_VOQ_CNT_W] = free_count_q
        + {{(RSF_VOQ_CNT_W - 1) {1'b0}}, pop | flush_go}
        + (ws_drop ? {{(RSF_VOQ_CNT_W - CellCntW) {1'b0}}, pkt_len} : {RSF_VOQ_CNT_W{1'b0}})
        - {{(RSF_VOQ_CNT_W - 1) {1'b0}}, alloc_issue};

    // spare ring, taken from the front and filled at the back
    case ({
      alloc_done, ws_store
    })
      2'b01: begin
        free_d[Spare0Lo+:RSF_CBUF_AW] = spare1_q;
        free_d[SpareCntLo+:SpareCntW] = spare_count_q - 1'b1;
      end
      2'b10: begin
        if (spare_count_q == {SpareCntW{1'b0}}) begin
          free_d[Spare0Lo+:RSF_CBUF_AW] = free_head_q;
        end else begin
          free_d[Spare1Lo+:RSF_CBUF_AW] = free_head_q;
        end
        free_d[SpareCntLo+:SpareCntW] = spare_count_q + 1'b1;
      end
      2'b11: begin
        if (spare_count_q == SparesFull) begin
          free_d[Spare0Lo+:RSF_CBUF_AW] = spare1_q;
          free_d[Spare1Lo+:RSF_CBUF_AW] = free_head_q;
        end else begin
          free_d[Spare0Lo+:RSF_CBUF_AW] = free_head_q;
        end
      end
      default: ;
    endcase
  end

  rsf_preg #(
      .WIDTH      (FreeW),
      .RESET_VALUE(FreeReset)
  ) u_free (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (free_d),
      .q    (free_q),
      .err  (free_perr)
  );

  // A link read was issued last cycle
  wire link_read_perr;

  rsf_preg #(
      .WIDTH(1)
  ) u_link_read (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (pop | flush_go | alloc_issue),
      .q    (link_read_q),
      .err  (link_read_perr)
  );

  // Link RAM, port A reads and port B writes
  reg b_write;
  reg [RSF_CBUF_AW-1:0] b_addr;
  reg [LinkDataW-1:0] b_word;
  wire [CheckW-1:0] b_check;

  always @* begin
    b_write = 1'b0;
    b_addr  = free_tail_q;
    b_word  = {LinkDataW{1'b0}};
    if (in_init) begin
      b_write = 1'b1;
      b_addr = init_index_q;
      b_word[LinkNextLo+:RSF_CBUF_AW] = init_index_q + 1'b1;
    end else if (pop) begin
      b_write = 1'b1;
      b_addr = free_tail_q;
      b_word[LinkNextLo+:RSF_CBUF_AW] = pop_head;
    end else if (flush_go) begin
      b_write = 1'b1;
      b_addr = free_tail_q;
      b_word[LinkNextLo+:RSF_CBUF_AW] = flush_head;
    end else if (ws_link) begin
      b_write = 1'b1;
      b_addr = spare0_q;
      b_word[LinkNextLo+:RSF_CBUF_AW] = spare1_q;
    end else if (ws_append && !app_empty) begin
      b_write = 1'b1;
      b_addr = app_old_tail;
      b_word[LinkNextLo+:RSF_CBUF_AW] = pkt_head;
      b_word[LinkLenLo+:LenM1W] = pkt_len[LenM1W-1:0] - 1'b1;
      b_word[LinkBytesLo+:RSF_SIZE_W] = ent_bytes;
      b_word[LinkSched] = ent_sched;
    end else if (ws_drop) begin
      b_write = 1'b1;
      b_addr = free_tail_q;
      b_word[LinkNextLo+:RSF_CBUF_AW] = pkt_head;
    end
  end

  wire [SecdedW-1:0] b_word_wide;
  // Port B only writes
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RSF_LINK_W-1:0] link_b_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  assign b_word_wide = {{(SecdedW - LinkDataW) {1'b0}}, b_word};

  rsf_secded_enc u_link_enc (
      .data (b_word_wide),
      .lat  (sm_latent),
      .check(b_check)
  );

  rsf_ram_2p #(
      .DEPTH (RSF_CBUF_CELLS),
      .WIDTH (RSF_LINK_W),
      .ADDR_W(RSF_CBUF_AW)
  ) u_link_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .a_en   (pop | flush_go | alloc_issue),
      .a_we   (1'b0),
      .a_addr (pop ? pop_head : (flush_go ? flush_head : alloc_addr)),
      .a_wdata({RSF_LINK_W{1'b0}}),
      .a_rdata(link_rdata),
      .b_en   (b_write),
      .b_we   (1'b1),
      .b_addr (b_addr),
      .b_wdata({b_check, b_word}),
      .b_rdata(link_b_rdata)
  );

  // Cell buffer, pops have the port
  wire [CbufCheckW-1:0] cbuf_check;
  wire [RSF_CELL_ECC_BITS-1:0] cbuf_rdata;

  rsf_secded_enc_w #(
      .LANES(RSF_ECC_LANES)
  ) u_cbuf_enc (
      .data (ent_data),
      .lat  (sm_latent),
      .check(cbuf_check)
  );

  rsf_ram_sp #(
      .DEPTH (RSF_CBUF_CELLS),
      .WIDTH (RSF_CELL_ECC_BITS),
      .ADDR_W(RSF_CBUF_AW)
  ) u_cbuf (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pop | ws_store),
      .we   (!pop),
      .addr (pop ? pop_head : spare0_q),
      .wdata({cbuf_check, ent_data}),
      .rdata(cbuf_rdata)
  );

  // Queues. An uncorrectable next pointer still moves the head, so the rest
  // of that queue is lost and only the ECC2 flag tells.
  wire voq_perr;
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
      .flush_allow    (flush_allow),
      .flush_go       (flush_go),
      .flush_head     (flush_head),
      .s1_sop         (step_sop),
      .s1_eop         (step_eop),
      .s1_size        (step_size),
      .s1_flush       (flush_s1),
      .link_next      (link_next),
      .link_len       (link_len),
      .link_bytes     (link_bytes),
      .link_sched     (link_sched),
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
      .csr_ep_count   (csr_ep_count),
      .peer_lost      (crd_peer_lost),
      .go_valid       (spr_go_valid),
      .go_voq         (spr_go_voq),
      .go_done        (crd_go_done),
      .go_ok          (crd_go_ok),
      .upd_valid      (ing_voq_upd_valid),
      .upd_voq        (ing_voq_upd_voq),
      .upd_cells      (ing_voq_upd_cells),
      .upd_head_len   (ing_voq_upd_head_len),
      .upd_head_sched (ing_voq_upd_head_sched),
      .upd_head_new   (ing_voq_upd_head_new),
      .voq_nonempty   (ing_voq_nonempty),
      .voq_sched      (ing_voq_sched),
      .table_bad      (table_bad),
      .err            (voq_perr)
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

  // Pop, stages 2 and 3
  reg [RSF_CELL_ECC_BITS-1:0] cell_s2_q;
  reg [RSF_CELL_BITS-1:0] cell_s3_q;
  wire [RSF_CELL_BITS-1:0] cell_fixed;
  wire cell_single_raw;
  wire cell_double_raw;
  wire cell_single;
  wire cell_double;

  // RAM output is registered before the wide decoder
  always @(posedge clk) begin
    if (s1_valid) begin
      cell_s2_q <= cbuf_rdata;
    end
  end

  rsf_secded_dec_w #(
      .LANES(RSF_ECC_LANES)
  ) u_cbuf_dec (
      .data      (cell_s2_q[RSF_CELL_BITS-1:0]),
      .check     (cell_s2_q[RSF_CELL_ECC_BITS-1-:CbufCheckW]),
      .data_out  (cell_fixed),
      .err_single(cell_single_raw),
      .err_double(cell_double_raw)
  );

  assign cell_single = s2_valid & cell_single_raw;
  assign cell_double = s2_valid & cell_double_raw;

  always @* begin
    pipe_s3_d = pipe_s2_q;
    pipe_s3_d[PipeSingle] = pipe_s2_q[PipeSingle] | cell_single;
    pipe_s3_d[PipeDouble] = pipe_s2_q[PipeDouble] | cell_double;
  end

  always @(posedge clk) begin
    if (s2_valid) begin
      cell_s3_q <= cell_fixed;
    end
  end

  rsf_preg #(
      .WIDTH(PipeW)
  ) u_pipe_s1 (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (pipe_s1_d),
      .q    (pipe_s1_q),
      .err  (s1_perr)
  );

  rsf_preg #(
      .WIDTH(PipeW)
  ) u_pipe_s2 (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (pipe_s2_d),
      .q    (pipe_s2_q),
      .err  (s2_perr)
  );

  rsf_preg #(
      .WIDTH(PipeW)
  ) u_pipe_s3 (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (pipe_s3_d),
      .q    (pipe_s3_q),
      .err  (s3_perr)
  );

  assign ing_cell_valid  = pipe_s3_q[PipeValid];
  assign ing_cell_tag    = pipe_s3_q[PipeTagLo+:RSF_PLANE_W];
  assign ing_cell_sop    = pipe_s3_q[PipeSop];
  assign ing_cell_eop    = pipe_s3_q[PipeEop];
  assign ing_cell_size   = pipe_s3_q[PipeSizeLo+:RSF_SIZE_W];
  assign ing_cell_uncorr = pipe_s3_q[PipeValid] & pipe_s3_q[PipeDouble];
  assign ing_cell_data   = cell_s3_q;

  // Corrected errors, owed pulses when two land in one cycle
  wire alloc_single;
  wire [OwedW-1:0] owed_q;
  reg [OwedW-1:0] owed_d;
  wire owed_perr;
  wire [OwedW:0] owed_sum;
  wire corr_evt;

  assign alloc_single = alloc_done & link_single;
  assign owed_sum = {1'b0, owed_q} + {{OwedW{1'b0}}, cell_single}
      + {{OwedW{1'b0}}, s1_valid & link_single} + {{OwedW{1'b0}}, alloc_single}
      + {{OwedW{1'b0}}, flush_s1 & link_single};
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
        drop_now[reason_index] = pipe_s2_q[PipeValid] & pipe_s3_d[PipeDouble];
      end else if (reason_index == RSF_DROP_ING_FLUSH) begin
        drop_now[reason_index] = flush_evt;
      end else begin
        drop_now[reason_index] = ws_end & !ent_good & (ent_reason == reason_index[ReasonW-1:0]);
      end
    end
  end

  localparam integer EvtW = RSF_ING_NDROP + 4;
  wire [EvtW-1:0] evt_q;
  wire evt_perr;
  wire link_double_q;
  wire table_bad_q;

  rsf_preg #(
      .WIDTH(EvtW)
  ) u_evt (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({table_bad, link_double, corr_evt, ws_append, drop_now}),
      .q    (evt_q),
      .err  (evt_perr)
  );

  assign ing_drop_evt = evt_q[RSF_ING_NDROP-1:0];
  assign ing_pkt_in_evt = evt_q[RSF_ING_NDROP];
  assign ing_ecc_corr_evt = evt_q[RSF_ING_NDROP+1];
  assign link_double_q = evt_q[RSF_ING_NDROP+2];
  assign table_bad_q = evt_q[RSF_ING_NDROP+3];

  // Checker flags. Register parity and FSM checks stay combinational on
  // their flops because rsf_sm registers them once more within its 2-cycle
  // budget. RAM checks go from the raw macro output into a flop.
  assign ing_chk[RSF_CHK_PARITY] = table_bad_q | fsm_perr | init_perr | free_perr | chain_perr | link_read_perr
      | voq_perr | rx_perr | s1_perr | s2_perr | s3_perr | owed_perr | flush_owed_perr | evt_perr;
  assign ing_chk[RSF_CHK_FSM] = fsm_bad;
  assign ing_chk[RSF_CHK_TVEC] = 1'b0;
  assign ing_chk[RSF_CHK_RELCMP] = 1'b0;
  assign ing_chk[RSF_CHK_ECC1] = ing_ecc_corr_evt;
  assign ing_chk[RSF_CHK_ECC2] = link_double_q;
  assign ing_chk[RSF_CHK_CRC] = 1'b0;

endmodule
