// VOQ state of the 64 ingress queues, served by one pipeline that takes one
// request per cycle: a pop from rsf_spr, an append from the write stage or a
// flush step. Stage 0 reads the table, stage 1 computes the new head packet
// and loads the update register, and the head pointer is written a cycle
// later from a pending register. Head packet fields sit in
// a parity-protected table RAM, pointers and counts in register files.
module rsf_ing_voq (
    clk,
    rst_n,
    lat,
    init,
    init_index,
    pop_valid,
    pop_voq,
    pop_head,
    flush_head,
    flush_go,
    flush_voq,
    s1_sop,
    s1_eop,
    s1_size,
    s1_flush,
    link_next,
    link_len,
    link_bytes,
    link_sched,
    link_bad,
    peek_want,
    peek_addr,
    peek_read,
    app_pending,
    app_valid,
    app_voq,
    app_head,
    app_tail,
    app_len,
    app_bytes,
    app_sched,
    app_empty,
    app_old_tail,
    look_head_voq,
    look_head_cells,
    look_cur_voq,
    look_cur_cells,
    go_granted,
    go_grant_voq,
    drop_busy,
    upd_valid,
    upd_voq,
    upd_cells,
    upd_head_len,
    upd_head_sched,
    upd_head_new,
    upd_next_len,
    upd_flush_sop,
    voq_nonempty,
    voq_sched,
    busy,
    flushing,
    table_bad,
    err
);

  `include "rsf_params.vh"

  localparam integer PosW = 5;

  // Table word: head packet length, bytes in its last cell, cells already
  // popped from it, scheduled flag, parity
  localparam integer TabLenLo = 0;
  localparam integer TabBytesLo = TabLenLo + RSF_SIZE_W;
  localparam integer TabPosLo = TabBytesLo + RSF_SIZE_W;
  localparam integer TabSched = TabPosLo + PosW;
  localparam integer TabDataW = TabSched + 1;
  localparam integer TabW = TabDataW + 1;

  // Request kinds
  localparam [1:0] KindPop = 2'd1;
  localparam [1:0] KindApp = 2'd2;
  localparam [1:0] KindFlush = 2'd3;

  // Stage 1 register
  localparam integer S1Valid = 0;
  localparam integer S1KindLo = 1;
  localparam integer S1VoqLo = S1KindLo + 2;
  localparam integer S1Empty = S1VoqLo + RSF_VOQ_W;
  localparam integer S1LenLo = S1Empty + 1;
  localparam integer S1BytesLo = S1LenLo + RSF_SIZE_W;
  localparam integer S1Sched = S1BytesLo + RSF_SIZE_W;
  localparam integer S1HeadLo = S1Sched + 1;
  localparam integer S1W = S1HeadLo + RSF_CBUF_AW;

  // Update register
  localparam integer UpdValid = 0;
  localparam integer UpdVoqLo = 1;
  localparam integer UpdCellsLo = UpdVoqLo + RSF_VOQ_W;
  localparam integer UpdLenLo = UpdCellsLo + RSF_VOQ_CNT_W;
  localparam integer UpdSched = UpdLenLo + RSF_SIZE_W;
  localparam integer UpdNew = UpdSched + 1;
  localparam integer UpdNextLo = UpdNew + 1;
  localparam integer UpdFlushSop = UpdNextLo + RSF_SIZE_W;
  localparam integer UpdW = UpdFlushSop + 1;

  // Pending head write
  localparam integer PendValid = 0;
  localparam integer PendVoqLo = 1;
  localparam integer PendHeadLo = PendVoqLo + RSF_VOQ_W;
  localparam integer PendW = PendHeadLo + RSF_CBUF_AW;

  input wire clk;
  input wire rst_n;
  input wire lat;
  input wire init;
  input wire [RSF_VOQ_W-1:0] init_index;

  input wire pop_valid;
  input wire [RSF_VOQ_W-1:0] pop_voq;
  output wire [RSF_CBUF_AW-1:0] pop_head;
  output wire [RSF_CBUF_AW-1:0] flush_head;

  input wire flush_go;
  input wire [RSF_VOQ_W-1:0] flush_voq;

  output wire s1_sop;
  output wire s1_eop;
  output wire [RSF_SIZE_W-1:0] s1_size;
  output wire s1_flush;
  input wire [RSF_CBUF_AW-1:0] link_next;
  input wire [RSF_SIZE_W-1:0] link_len;
  input wire [RSF_SIZE_W-1:0] link_bytes;
  input wire link_sched;
  input wire link_bad;
  output wire peek_want;
  output wire [RSF_CBUF_AW-1:0] peek_addr;
  input wire peek_read;

  input wire app_pending;
  input wire app_valid;
  input wire [RSF_VOQ_W-1:0] app_voq;
  input wire [RSF_CBUF_AW-1:0] app_head;
  input wire [RSF_CBUF_AW-1:0] app_tail;
  input wire [RSF_SIZE_W-1:0] app_len;
  input wire [RSF_SIZE_W-1:0] app_bytes;
  input wire app_sched;
  output wire app_empty;
  output wire [RSF_CBUF_AW-1:0] app_old_tail;

  input wire [RSF_VOQ_W-1:0] look_head_voq;
  output wire [RSF_VOQ_CNT_W-1:0] look_head_cells;
  input wire [RSF_VOQ_W-1:0] look_cur_voq;
  output wire [RSF_VOQ_CNT_W-1:0] look_cur_cells;

  input wire go_granted;
  input wire [RSF_VOQ_W-1:0] go_grant_voq;
  input wire drop_busy;

  output wire upd_valid;
  output wire [RSF_VOQ_W-1:0] upd_voq;
  output wire [RSF_VOQ_CNT_W-1:0] upd_cells;
  output wire [RSF_SIZE_W-1:0] upd_head_len;
  output wire upd_head_sched;
  output wire upd_head_new;
  output wire [RSF_SIZE_W-1:0] upd_next_len;
  output wire upd_flush_sop;
  output wire [RSF_NUM_VOQ-1:0] voq_nonempty;
  output wire [RSF_NUM_VOQ-1:0] voq_sched;
  output wire [RSF_NUM_VOQ-1:0] busy;
  output wire [RSF_NUM_VOQ-1:0] flushing;
  output wire table_bad;
  output wire err;

  // Stage 0 request
  wire [1:0] s0_kind;
  wire [RSF_VOQ_W-1:0] s0_voq;
  wire s0_valid;

  // The table is read every cycle. The address does not wait for the write
  // stage to decide, because a last cell waiting there keeps flush steps off.
  assign s0_valid = pop_valid | app_valid | flush_go;
  assign s0_kind  = pop_valid ? KindPop : (app_valid ? KindApp : KindFlush);
  assign s0_voq   = pop_valid ? pop_voq : (app_pending ? app_voq : flush_voq);

  wire [S1W-1:0] s1_q;
  reg [S1W-1:0] s1_d;
  wire s1_perr;
  wire s1_valid;
  wire [1:0] s1_kind;
  wire [RSF_VOQ_W-1:0] s1_voq;
  wire s1_app;
  wire s1_step;

  assign s1_valid = s1_q[S1Valid];
  assign s1_kind  = s1_q[S1KindLo+:2];
  assign s1_voq   = s1_q[S1VoqLo+:RSF_VOQ_W];
  assign s1_step  = s1_valid & (s1_kind != KindApp);
  assign s1_flush = s1_valid & (s1_kind == KindFlush);
  assign s1_app   = s1_valid & (s1_kind == KindApp);

  // Pointer and count register files
  wire [RSF_NUM_VOQ*RSF_CBUF_AW-1:0] head_bus;
  wire [RSF_NUM_VOQ*RSF_CBUF_AW-1:0] tail_bus;
  wire [RSF_NUM_VOQ*RSF_VOQ_CNT_W-1:0] cells_bus;
  wire [RSF_NUM_VOQ-1:0] head_perr;
  wire [RSF_NUM_VOQ-1:0] tail_perr;
  wire [RSF_NUM_VOQ-1:0] cells_perr;
  wire [PendW-1:0] pend_q;
  wire [RSF_VOQ_CNT_W-1:0] append_count;
  wire [RSF_VOQ_CNT_W-1:0] step_count;

  genvar v;
  generate
    for (v = 0; v < RSF_NUM_VOQ; v = v + 1) begin : g_voq
      wire head_sel;
      wire append_sel;
      wire step_sel;

      assign head_sel   = pend_q[PendValid] & (pend_q[PendVoqLo+:RSF_VOQ_W] == v);
      assign append_sel = app_valid & (app_voq == v);
      assign step_sel   = s1_step & (s1_voq == v);

      rsf_preg #(
          .WIDTH(RSF_CBUF_AW)
      ) u_head (
          .clk  (clk),
          .rst_n(rst_n),
          .lat  (lat),
          .en   (head_sel),
          .d    (pend_q[PendHeadLo+:RSF_CBUF_AW]),
          .q    (head_bus[v*RSF_CBUF_AW+:RSF_CBUF_AW]),
          .err  (head_perr[v])
      );

      rsf_preg #(
          .WIDTH(RSF_CBUF_AW)
      ) u_tail (
          .clk  (clk),
          .rst_n(rst_n),
          .lat  (lat),
          .en   (append_sel),
          .d    (app_tail),
          .q    (tail_bus[v*RSF_CBUF_AW+:RSF_CBUF_AW]),
          .err  (tail_perr[v])
      );

      // An append and a step of one queue in one cycle are merged into the
      // append's write, which already takes the step's cell off.
      rsf_preg #(
          .WIDTH(RSF_VOQ_CNT_W)
      ) u_cells (
          .clk  (clk),
          .rst_n(rst_n),
          .lat  (lat),
          .en   (append_sel | step_sel),
          .d    (append_sel ? append_count : step_count),
          .q    (cells_bus[v*RSF_VOQ_CNT_W+:RSF_VOQ_CNT_W]),
          .err  (cells_perr[v])
      );
    end
  endgenerate

  // Head reads. The head of a step is written two cycles after its request,
  // so a read in between takes it from the pending register. Pops get a read
  // port of their own to keep the pop valid off the cell buffer address.
  wire pend_hit_pop;
  wire pend_hit_flush;

  assign pend_hit_pop = pend_q[PendValid] & (pend_q[PendVoqLo+:RSF_VOQ_W] == pop_voq);
  assign pend_hit_flush = pend_q[PendValid] & (pend_q[PendVoqLo+:RSF_VOQ_W] == flush_voq);
  assign pop_head = pend_hit_pop ? pend_q[PendHeadLo+:RSF_CBUF_AW]
                                 : head_bus[pop_voq*RSF_CBUF_AW+:RSF_CBUF_AW];
  assign flush_head = pend_hit_flush ? pend_q[PendHeadLo+:RSF_CBUF_AW]
                                     : head_bus[flush_voq*RSF_CBUF_AW+:RSF_CBUF_AW];
  assign look_head_cells = cells_bus[look_head_voq*RSF_VOQ_CNT_W+:RSF_VOQ_CNT_W];
  assign look_cur_cells = cells_bus[look_cur_voq*RSF_VOQ_CNT_W+:RSF_VOQ_CNT_W];

  // Append, stage 0. A step in stage 1 writes its count only at the end of
  // this cycle, so an append to the same queue takes the step's cell off.
  wire [RSF_VOQ_CNT_W-1:0] app_cells;
  wire app_step_same;

  assign app_cells = cells_bus[app_voq*RSF_VOQ_CNT_W+:RSF_VOQ_CNT_W];
  assign app_step_same = s1_step & (s1_voq == app_voq);
  assign app_empty = app_cells == {{(RSF_VOQ_CNT_W - 1) {1'b0}}, app_step_same};
  assign app_old_tail = tail_bus[app_voq*RSF_CBUF_AW+:RSF_CBUF_AW];
  assign append_count = app_cells + {{(RSF_VOQ_CNT_W - RSF_SIZE_W) {1'b0}}, app_len}
      - {{(RSF_VOQ_CNT_W - 1) {1'b0}}, app_step_same};

  always @* begin
    s1_d = {S1W{1'b0}};
    s1_d[S1Valid] = s0_valid;
    s1_d[S1KindLo+:2] = s0_kind;
    s1_d[S1VoqLo+:RSF_VOQ_W] = s0_voq;
    s1_d[S1Empty] = app_empty;
    s1_d[S1LenLo+:RSF_SIZE_W] = app_len;
    s1_d[S1BytesLo+:RSF_SIZE_W] = app_bytes;
    s1_d[S1Sched] = app_sched;
    s1_d[S1HeadLo+:RSF_CBUF_AW] = app_head;
  end

  rsf_preg #(
      .WIDTH(S1W)
  ) u_s1 (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (s1_d),
      .q    (s1_q),
      .err  (s1_perr)
  );

  // Table RAM, read in stage 0 and written in stage 1
  wire [TabW-1:0] tab_rdata;
  wire [TabW-1:0] tab_wword;
  reg [TabDataW-1:0] tab_new;
  wire tab_we;
  wire [RSF_VOQ_W-1:0] tab_waddr;
  // The read data of port B is not used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TabW-1:0] tab_b_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  rsf_ram_2p #(
      .DEPTH (RSF_NUM_VOQ),
      .WIDTH (TabW),
      .ADDR_W(RSF_VOQ_W)
  ) u_table (
      .clk    (clk),
      .rst_n  (rst_n),
      .a_en   (1'b1),
      .a_we   (1'b0),
      .a_addr (s0_voq),
      .a_wdata({TabW{1'b0}}),
      .a_rdata(tab_rdata),
      .b_en   (tab_we),
      .b_we   (1'b1),
      .b_addr (tab_waddr),
      .b_wdata(tab_wword),
      .b_rdata(tab_b_rdata)
  );

  // Stage 1 writes the word that stage 0 reads in the same cycle, and the
  // RAM returns the old one, so the last written word is kept for one cycle.
  localparam integer FwdValid = 0;
  localparam integer FwdVoqLo = 1;
  localparam integer FwdWordLo = FwdVoqLo + RSF_VOQ_W;
  localparam integer FwdW = FwdWordLo + TabDataW;

  wire [FwdW-1:0] fwd_q;
  wire fwd_perr;
  wire fwd_hit;
  wire [TabDataW-1:0] word;
  wire tab_parity_bad;

  assign fwd_hit = fwd_q[FwdValid] & (fwd_q[FwdVoqLo+:RSF_VOQ_W] == s1_voq);
  assign word = fwd_hit ? fwd_q[FwdWordLo+:TabDataW] : tab_rdata[TabDataW-1:0];

  // Every word read after the init pass is checked, request or not, so the
  // table checker also fires when the latent input was high during init.
  wire read_ok_q;
  wire read_ok_perr;

  rsf_preg #(
      .WIDTH(1)
  ) u_read_ok (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (!init),
      .q    (read_ok_q),
      .err  (read_ok_perr)
  );

  assign tab_parity_bad = read_ok_q & ^tab_rdata;
  assign table_bad = tab_parity_bad;

  rsf_preg #(
      .WIDTH(FwdW)
  ) u_fwd (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({tab_new, s1_voq, s1_valid}),
      .q    (fwd_q),
      .err  (fwd_perr)
  );

  assign tab_we    = init | s1_valid;
  assign tab_waddr = init ? init_index : s1_voq;
  assign tab_wword = init ? {lat, {TabDataW{1'b0}}} : {(^tab_new) ^ lat, tab_new};

  // Stage 1
  wire [RSF_SIZE_W-1:0] len;
  wire [RSF_SIZE_W-1:0] bytes;
  wire [PosW-1:0] pos;
  wire [RSF_VOQ_CNT_W-1:0] cells_old;
  wire [RSF_SIZE_W-1:0] head_unsent;
  reg [RSF_SIZE_W-1:0] held;
  wire last_cell;
  wire next_packet;
  wire head_new;
  wire charged_flush;
  wire [RSF_NUM_VOQ-1:0] behind_charged;

  // Count register files are read in stage 1 and are always current, because
  // an append in stage 0 writes its count only at the end of this cycle.
  assign cells_old = cells_bus[s1_voq*RSF_VOQ_CNT_W+:RSF_VOQ_CNT_W];
  assign step_count = cells_old - 1'b1;
  assign len = word[TabLenLo+:RSF_SIZE_W];
  assign bytes = word[TabBytesLo+:RSF_SIZE_W];
  assign pos = word[TabPosLo+:PosW];

  assign s1_sop = pos == {PosW{1'b0}};
  assign s1_eop = ({1'b0, pos} + 1'b1) == len;
  assign s1_size = s1_eop ? bytes : (s1_sop ? len : {RSF_SIZE_W{1'b0}});

  assign last_cell = s1_step & (cells_old == {{(RSF_VOQ_CNT_W - 1) {1'b0}}, 1'b1});
  assign next_packet = s1_step & s1_eop & !last_cell;
  assign head_new = (next_packet & !charged_flush) | (s1_app & s1_q[S1Empty]);

  always @* begin
    tab_new = word;
    if (s1_app && s1_q[S1Empty]) begin
      tab_new = {TabDataW{1'b0}};
      tab_new[TabLenLo+:RSF_SIZE_W] = s1_q[S1LenLo+:RSF_SIZE_W];
      tab_new[TabBytesLo+:RSF_SIZE_W] = s1_q[S1BytesLo+:RSF_SIZE_W];
      tab_new[TabSched] = s1_q[S1Sched];
    end else if (s1_step) begin
      if (last_cell) begin
        tab_new = {TabDataW{1'b0}};
      end else if (s1_eop) begin
        tab_new = {TabDataW{1'b0}};
        tab_new[TabLenLo+:RSF_SIZE_W] = link_len;
        tab_new[TabBytesLo+:RSF_SIZE_W] = link_bytes;
        tab_new[TabSched] = link_sched;
      end else begin
        tab_new[TabPosLo+:PosW] = pos + 1'b1;
      end
    end
  end

  // A head packet that the flush walk has begun, or that a disable took from
  // its go, is flushed to its EOP. It is no longer a head packet to send, so
  // the update shows no head and leaves its cells out.
  wire s1_flushing;
  wire flush_after;

  // A disable flushes a packet charged behind its head as well, so the EOP
  // step of the flushed head turns the packet behind into a flushing head.
  assign charged_flush = s1_step & s1_flush & s1_eop & !last_cell & behind_charged[s1_voq];

  assign s1_flushing = flushing[s1_voq];
  assign flush_after = s1_step ? ((s1_flush | s1_flushing) & !s1_eop & !last_cell) | charged_flush
                               : s1_flushing & !s1_q[S1Empty];

  // Cells the update leaves out, counted from the old word so that the link
  // word of a new head packet stays off this path. A new head has not started.
  assign head_unsent = len - {1'b0, pos};

  always @* begin
    if (s1_step) begin
      held = s1_eop ? (charged_flush ? link_len + 1'b1 : {{(RSF_SIZE_W - 1) {1'b0}}, 1'b1})
                    : head_unsent;
    end else if (s1_q[S1Empty] || (pos == {PosW{1'b0}} && !s1_flushing)) begin
      held = {RSF_SIZE_W{1'b0}};
    end else begin
      held = head_unsent;
    end
  end

  // Pending head write. The link word is read only for steps, so other
  // requests load zeros rather than an undefined pointer.
  wire [PendW-1:0] pend_d;
  wire pend_perr;

  assign pend_d[PendValid] = (s1_step & !last_cell) | (s1_app & s1_q[S1Empty]);
  assign pend_d[PendVoqLo+:RSF_VOQ_W] = s1_voq;
  assign pend_d[PendHeadLo+:RSF_CBUF_AW] = s1_app ? s1_q[S1HeadLo+:RSF_CBUF_AW]
      : (s1_step ? link_next : {RSF_CBUF_AW{1'b0}});

  rsf_preg #(
      .WIDTH(PendW)
  ) u_pend (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (pend_d),
      .q    (pend_q),
      .err  (pend_perr)
  );

  // Look-ahead walk. The descriptor of the packet behind a head sits in the
  // link word of the head's last cell, so we follow the head packet in
  // progress down its chain, one link read in a cycle that leaves port A
  // free, and report that descriptor's length with the VOQ's updates. A
  // walk that the pops catch up with starts again at the next cell to pop,
  // because the cells behind the pops go back to the free list.
  localparam integer PeekValid = 0;
  localparam integer PeekDone = 1;
  localparam integer PeekRead = 2;
  localparam integer PeekVoqLo = 3;
  localparam integer PeekAddrLo = PeekVoqLo + RSF_VOQ_W;
  localparam integer PeekLeftLo = PeekAddrLo + RSF_CBUF_AW;
  localparam integer PeekLenLo = PeekLeftLo + PosW;
  localparam integer PeekW = PeekLenLo + RSF_SIZE_W;
  localparam [PosW-1:0] PosTwo = 2;

  wire [PeekW-1:0] peek_q;
  reg [PeekW-1:0] peek_d;
  wire peek_perr;
  wire [PosW-1:0] start_left;
  wire credit_pop;
  wire peek_start;
  wire peek_stop;
  wire peek_hit;
  wire [RSF_VOQ_CNT_W-1:0] cells_before;
  wire app_behind_head;
  reg [RSF_SIZE_W-1:0] next_len;

  // Cells from the next one to pop to the head's last cell, modulo 32 so
  // that a 32-cell head needs no sixth bit.
  assign start_left = len[PosW-1:0] - pos - PosTwo;
  assign credit_pop = s1_valid & (s1_kind == KindPop) & !s1_eop & !word[TabSched];
  assign peek_start = credit_pop & (!peek_q[PeekValid] | ((peek_q[PeekVoqLo+:RSF_VOQ_W] == s1_voq)
      & !peek_q[PeekDone] & (peek_q[PeekLeftLo+:PosW] > start_left)));
  assign peek_stop = drop_busy | init
      | (s1_step & s1_eop & (peek_q[PeekVoqLo+:RSF_VOQ_W] == s1_voq));

  always @* begin
    peek_d = peek_q;
    peek_d[PeekRead] = peek_read & !peek_start & !peek_stop;
    if (peek_q[PeekRead]) begin
      if (link_bad) begin
        peek_d[PeekValid] = 1'b0;
      end else if (peek_q[PeekLeftLo+:PosW] == {PosW{1'b0}}) begin
        peek_d[PeekDone] = 1'b1;
        peek_d[PeekLenLo+:RSF_SIZE_W] = link_sched ? {RSF_SIZE_W{1'b0}} : link_len;
      end else begin
        peek_d[PeekAddrLo+:RSF_CBUF_AW] = link_next;
        peek_d[PeekLeftLo+:PosW] = peek_q[PeekLeftLo+:PosW] - 1'b1;
      end
    end
    if (app_valid && (app_voq == peek_q[PeekVoqLo+:RSF_VOQ_W]) && peek_q[PeekDone] &&
        (peek_q[PeekLenLo+:RSF_SIZE_W] == {RSF_SIZE_W{1'b0}})) begin
      peek_d[PeekDone] = 1'b0;
    end
    if (peek_start) begin
      peek_d[PeekValid] = 1'b1;
      peek_d[PeekDone] = 1'b0;
      peek_d[PeekVoqLo+:RSF_VOQ_W] = s1_voq;
      peek_d[PeekAddrLo+:RSF_CBUF_AW] = link_next;
      peek_d[PeekLeftLo+:PosW] = start_left;
      peek_d[PeekLenLo+:RSF_SIZE_W] = {RSF_SIZE_W{1'b0}};
    end
    if (peek_stop) begin
      peek_d[PeekValid] = 1'b0;
      peek_d[PeekDone]  = 1'b0;
    end
  end

  rsf_preg #(
      .WIDTH(PeekW)
  ) u_peek (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (peek_d),
      .q    (peek_q),
      .err  (peek_perr)
  );

  assign peek_want = peek_q[PeekValid] & !peek_q[PeekDone] & !peek_q[PeekRead];
  assign peek_addr = peek_q[PeekAddrLo+:RSF_CBUF_AW];

  // Length behind the head. An append right behind the head gives it at
  // once, and a walk that found no packet behind reads the last cell again
  // after an append to its VOQ, which covers an append that met a pop in
  // stage 0. Scheduled packets are left out, since they are never charged.
  assign peek_hit = peek_q[PeekValid] & peek_q[PeekDone] & (peek_q[PeekVoqLo+:RSF_VOQ_W] == s1_voq);
  assign cells_before = cells_old - {{(RSF_VOQ_CNT_W - RSF_SIZE_W) {1'b0}}, s1_q[S1LenLo+:RSF_SIZE_W]};
  assign app_behind_head = s1_app & !s1_q[S1Empty] & !s1_flushing & !s1_q[S1Sched]
      & (cells_before == {{(RSF_VOQ_CNT_W - RSF_SIZE_W) {1'b0}}, head_unsent});

  always @* begin
    if ((s1_step & s1_eop) | flush_after) begin
      next_len = {RSF_SIZE_W{1'b0}};
    end else if (app_behind_head) begin
      next_len = s1_q[S1LenLo+:RSF_SIZE_W];
    end else if (peek_hit) begin
      next_len = peek_q[PeekLenLo+:RSF_SIZE_W];
    end else begin
      next_len = {RSF_SIZE_W{1'b0}};
    end
  end

  // Update stream
  wire [UpdW-1:0] upd_q;
  reg [UpdW-1:0] upd_d;
  wire upd_perr;

  always @* begin
    upd_d = {UpdW{1'b0}};
    upd_d[UpdValid] = s1_valid;
    upd_d[UpdVoqLo+:RSF_VOQ_W] = s1_voq;
    upd_d[UpdCellsLo+:RSF_VOQ_CNT_W] = cells_old - {{(RSF_VOQ_CNT_W - RSF_SIZE_W) {1'b0}}, held};
    upd_d[UpdLenLo+:RSF_SIZE_W] = flush_after ? {RSF_SIZE_W{1'b0}} : tab_new[TabLenLo+:RSF_SIZE_W];
    upd_d[UpdSched] = tab_new[TabSched] & !flush_after;
    upd_d[UpdNew] = head_new;
    upd_d[UpdNextLo+:RSF_SIZE_W] = next_len;
    upd_d[UpdFlushSop] = s1_flush & s1_sop;
  end

  rsf_preg #(
      .WIDTH(UpdW)
  ) u_upd (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (upd_d),
      .q    (upd_q),
      .err  (upd_perr)
  );

  assign upd_valid      = upd_q[UpdValid];
  assign upd_voq        = upd_q[UpdVoqLo+:RSF_VOQ_W];
  assign upd_cells      = upd_q[UpdCellsLo+:RSF_VOQ_CNT_W];
  assign upd_head_len   = upd_q[UpdLenLo+:RSF_SIZE_W];
  assign upd_head_sched = upd_q[UpdSched];
  assign upd_head_new   = upd_q[UpdNew];
  assign upd_next_len   = upd_q[UpdNextLo+:RSF_SIZE_W];
  assign upd_flush_sop  = upd_q[UpdFlushSop];

  // Summary flags, one register per queue to keep a wide parity tree off
  // stage 1. A head is busy from its go, or its first pop, to the pop of its
  // last cell, and a busy head is never flushed. A go that comes while the
  // head is busy charges the packet behind it, which is then marked and
  // takes over the busy flag at the EOP pop, or the flushing flag at the EOP
  // step of a head that a disable turned into a flushing one. A head is
  // flushing from the first flush step of a packet that is not its EOP to
  // the step of its EOP, and the walk takes it whatever the destination's
  // state is then. While drop_busy is high, a busy head turns into a
  // flushing one in a cycle with no pop or write of its own in the pipeline,
  // so every update shows the state its write left.
  wire [RSF_NUM_VOQ-1:0] sum_perr;

  generate
    for (v = 0; v < RSF_NUM_VOQ; v = v + 1) begin : g_sum
      wire write;
      wire popping;
      reg [4:0] sum_d;
      wire [4:0] sum_q;

      assign write = s1_valid & (s1_voq == v);
      assign popping = (pop_valid & (pop_voq == v)) | write;

      always @* begin
        sum_d = sum_q;
        if (write) begin
          sum_d[0] = !last_cell;
          sum_d[1] = !last_cell & tab_new[TabSched] & !flush_after;
          sum_d[3] = flush_after;
        end
        if (write && s1_kind == KindPop) begin
          sum_d[2] = !s1_eop | sum_q[4];
          sum_d[4] = sum_q[4] & !s1_eop;
        end
        if (write && s1_kind == KindFlush && s1_eop) begin
          sum_d[4] = 1'b0;
        end
        if (drop_busy && sum_q[2] && !popping) begin
          sum_d[1] = 1'b0;
          sum_d[2] = 1'b0;
          sum_d[3] = 1'b1;
        end
        // A go never starts a flushing head. The last go answers before a
        // disable can meet a busy head as it turns flushing, and such a go
        // charged the packet behind, which is marked so that it is flushed too.
        if (go_granted && go_grant_voq == v) begin
          if (sum_d[3]) begin
            sum_d[4] = sum_d[4] | sum_q[2];
          end else begin
            sum_d[4] = sum_d[2];
            sum_d[2] = 1'b1;
          end
        end
      end

      rsf_preg #(
          .WIDTH(5)
      ) u_summary (
          .clk  (clk),
          .rst_n(rst_n),
          .lat  (lat),
          .en   (1'b1),
          .d    (sum_d),
          .q    (sum_q),
          .err  (sum_perr[v])
      );

      assign voq_nonempty[v] = sum_q[0];
      assign voq_sched[v] = sum_q[1];
      assign busy[v] = sum_q[2];
      assign flushing[v] = sum_q[3];
      assign behind_charged[v] = sum_q[4];
    end
  endgenerate

  assign err = s1_perr | (|head_perr) | (|tail_perr) | (|cells_perr) | fwd_perr | upd_perr
      | pend_perr | (|sum_perr) | read_ok_perr | peek_perr;

endmodule
