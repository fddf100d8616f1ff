// VOQ state of the 64 ingress queues, served by one two-stage pipeline that
// takes one request per cycle: a pop from rsf_spr, an append from the write
// stage or a flush step. The head packet fields sit in a parity-protected
// table RAM, while head and tail pointers and cell counts sit in small
// register files because the pop, the append and the queue cap need them in
// the cycle they arrive. Every change is sent out as a VOQ update.
module rsf_ing_voq (
    clk,
    rst_n,
    lat,
    init,
    init_index,
    pop_valid,
    pop_voq,
    pop_head,
    flush_allow,
    flush_go,
    flush_head,
    s1_sop,
    s1_eop,
    s1_size,
    s1_flush,
    link_next,
    link_len,
    link_bytes,
    link_sched,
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
    csr_ep_count,
    peer_lost,
    go_valid,
    go_voq,
    go_done,
    go_ok,
    upd_valid,
    upd_voq,
    upd_cells,
    upd_head_len,
    upd_head_sched,
    upd_head_new,
    voq_nonempty,
    voq_sched,
    table_bad,
    err
);

  `include "rsf_params.vh"

  localparam integer PosW = 5;
  localparam integer LenM1W = 5;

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
  localparam integer UpdW = UpdNew + 1;

  input wire clk;
  input wire rst_n;
  input wire lat;
  input wire init;
  input wire [RSF_VOQ_W-1:0] init_index;

  input wire pop_valid;
  input wire [RSF_VOQ_W-1:0] pop_voq;
  output wire [RSF_CBUF_AW-1:0] pop_head;

  input wire flush_allow;
  output wire flush_go;
  output wire [RSF_CBUF_AW-1:0] flush_head;

  output wire s1_sop;
  output wire s1_eop;
  output wire [RSF_SIZE_W-1:0] s1_size;
  output wire s1_flush;
  input wire [RSF_CBUF_AW-1:0] link_next;
  input wire [LenM1W-1:0] link_len;
  input wire [RSF_SIZE_W-1:0] link_bytes;
  input wire link_sched;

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

  input wire [RSF_EPCNT_W-1:0] csr_ep_count;
  input wire [RSF_NUM_EP-1:0] peer_lost;
  input wire go_valid;
  input wire [RSF_VOQ_W-1:0] go_voq;
  input wire go_done;
  input wire go_ok;

  output wire upd_valid;
  output wire [RSF_VOQ_W-1:0] upd_voq;
  output wire [RSF_VOQ_CNT_W-1:0] upd_cells;
  output wire [RSF_SIZE_W-1:0] upd_head_len;
  output wire upd_head_sched;
  output wire upd_head_new;
  output wire [RSF_NUM_VOQ-1:0] voq_nonempty;
  output wire [RSF_NUM_VOQ-1:0] voq_sched;
  output wire table_bad;
  output wire err;

  // Stage 0 request
  wire [1:0] s0_kind;
  wire [RSF_VOQ_W-1:0] s0_voq;
  wire s0_valid;
  wire [RSF_VOQ_W-1:0] flush_voq;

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

  // Pointer and count register files
  wire [RSF_NUM_VOQ*RSF_CBUF_AW-1:0] head_bus;
  wire [RSF_NUM_VOQ*RSF_CBUF_AW-1:0] tail_bus;
  wire [RSF_NUM_VOQ*RSF_VOQ_CNT_W-1:0] cells_bus;
  wire [RSF_NUM_VOQ-1:0] head_perr;
  wire [RSF_NUM_VOQ-1:0] tail_perr;
  wire [RSF_NUM_VOQ-1:0] cells_perr;
  wire head_we;
  reg [RSF_CBUF_AW-1:0] head_wdata;
  wire append_count_we;
  wire [RSF_VOQ_CNT_W-1:0] append_count;
  wire step_count_we;
  wire [RSF_VOQ_CNT_W-1:0] step_count;

  genvar v;
  generate
    for (v = 0; v < RSF_NUM_VOQ; v = v + 1) begin : g_voq
      wire head_sel;
      wire tail_sel;
      wire append_sel;
      wire step_sel;

      assign head_sel   = head_we & (s1_voq == v);
      assign tail_sel   = app_valid & (app_voq == v);
      assign append_sel = append_count_we & (app_voq == v);
      assign step_sel   = step_count_we & (s1_voq == v);

      rsf_preg #(
          .WIDTH(RSF_CBUF_AW)
      ) u_head (
          .clk  (clk),
          .rst_n(rst_n),
          .lat  (lat),
          .en   (head_sel),
          .d    (head_wdata),
          .q    (head_bus[v*RSF_CBUF_AW+:RSF_CBUF_AW]),
          .err  (head_perr[v])
      );

      rsf_preg #(
          .WIDTH(RSF_CBUF_AW)
      ) u_tail (
          .clk  (clk),
          .rst_n(rst_n),
          .lat  (lat),
          .en   (tail_sel),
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

  // Pops and flush steps never meet, so they share one head read port
  wire [RSF_VOQ_W-1:0] head_read_voq;

  assign head_read_voq = pop_valid ? pop_voq : flush_voq;
  assign pop_head = head_bus[head_read_voq*RSF_CBUF_AW+:RSF_CBUF_AW];
  assign flush_head = pop_head;
  assign look_head_cells = cells_bus[look_head_voq*RSF_VOQ_CNT_W+:RSF_VOQ_CNT_W];
  assign look_cur_cells = cells_bus[look_cur_voq*RSF_VOQ_CNT_W+:RSF_VOQ_CNT_W];

  // Append, stage 0. The step in stage 1 has not written its count yet.
  wire [RSF_VOQ_CNT_W-1:0] app_cells;
  wire app_step_same;

  assign app_cells = cells_bus[app_voq*RSF_VOQ_CNT_W+:RSF_VOQ_CNT_W];
  assign app_step_same = s1_step & (s1_voq == app_voq);
  assign app_empty = app_cells == {{(RSF_VOQ_CNT_W - 1) {1'b0}}, app_step_same};
  assign app_old_tail = tail_bus[app_voq*RSF_CBUF_AW+:RSF_CBUF_AW];
  assign append_count_we = app_valid;
  assign append_count = app_cells + {{(RSF_VOQ_CNT_W - RSF_SIZE_W) {1'b0}}, app_len}
      - {{(RSF_VOQ_CNT_W - 1) {1'b0}}, app_step_same};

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
  wire [RSF_VOQ_CNT_W-1:0] cells_new;
  wire last_cell;
  wire next_packet;
  wire head_new;

  assign len = word[TabLenLo+:RSF_SIZE_W];
  assign bytes = word[TabBytesLo+:RSF_SIZE_W];
  assign pos = word[TabPosLo+:PosW];
  assign cells_old = cells_bus[s1_voq*RSF_VOQ_CNT_W+:RSF_VOQ_CNT_W];

  assign s1_sop = pos == {PosW{1'b0}};
  assign s1_eop = ({1'b0, pos} + 1'b1) == len;
  assign s1_size = s1_eop ? bytes : (s1_sop ? len : {RSF_SIZE_W{1'b0}});

  assign cells_new = s1_step ? cells_old - 1'b1 : cells_old;
  assign last_cell = cells_new == {RSF_VOQ_CNT_W{1'b0}};
  assign next_packet = s1_step & s1_eop & !last_cell;
  assign head_new = next_packet | (s1_app & s1_q[S1Empty]);

  assign step_count_we = s1_step;
  assign step_count = cells_new;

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
        tab_new[TabLenLo+:RSF_SIZE_W] = {1'b0, link_len} + 1'b1;
        tab_new[TabBytesLo+:RSF_SIZE_W] = link_bytes;
        tab_new[TabSched] = link_sched;
      end else begin
        tab_new[TabPosLo+:PosW] = pos + 1'b1;
      end
    end
  end

  assign head_we = (s1_step & !last_cell) | (s1_app & s1_q[S1Empty]);

  always @* begin
    if (s1_app) begin
      head_wdata = s1_q[S1HeadLo+:RSF_CBUF_AW];
    end else begin
      head_wdata = link_next;
    end
  end

  // Update stream
  wire [UpdW-1:0] upd_q;
  reg [UpdW-1:0] upd_d;
  wire upd_perr;
  wire [RSF_SIZE_W-1:0] new_len;
  wire [PosW-1:0] new_pos;
  wire [RSF_SIZE_W-1:0] head_left;

  assign new_len   = tab_new[TabLenLo+:RSF_SIZE_W];
  assign new_pos   = tab_new[TabPosLo+:PosW];
  assign head_left = (new_pos == {PosW{1'b0}}) ? {RSF_SIZE_W{1'b0}} : new_len - {1'b0, new_pos};

  always @* begin
    upd_d = {UpdW{1'b0}};
    upd_d[UpdValid] = s1_valid;
    upd_d[UpdVoqLo+:RSF_VOQ_W] = s1_voq;
    upd_d[UpdCellsLo+:RSF_VOQ_CNT_W] = cells_new
        - {{(RSF_VOQ_CNT_W - RSF_SIZE_W) {1'b0}}, head_left};
    upd_d[UpdLenLo+:RSF_SIZE_W] = new_len;
    upd_d[UpdSched] = tab_new[TabSched];
    upd_d[UpdNew] = head_new;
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

  // Packet go, one request outstanding
  localparam integer GoValid = 0;
  localparam integer GoVoqLo = 1;
  localparam integer GoW = GoVoqLo + RSF_VOQ_W;

  wire [GoW-1:0] go_q;
  reg [GoW-1:0] go_d;
  wire go_perr;
  wire go_granted;

  always @* begin
    go_d = go_q;
    if (go_valid) begin
      go_d[GoValid] = 1'b1;
      go_d[GoVoqLo+:RSF_VOQ_W] = go_voq;
    end else if (go_done) begin
      go_d[GoValid] = 1'b0;
    end
  end

  rsf_preg #(
      .WIDTH(GoW)
  ) u_go (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (go_d),
      .q    (go_q),
      .err  (go_perr)
  );

  assign go_granted = go_done & go_ok & go_q[GoValid];

  // Summary flops. A head is busy from its go, or its first pop, to the pop
  // of its last cell, and a busy head is never flushed.
  localparam integer SumW = 3 * RSF_NUM_VOQ;

  wire [SumW-1:0] sum_q;
  reg [RSF_NUM_VOQ-1:0] nonempty_d;
  reg [RSF_NUM_VOQ-1:0] sched_d;
  reg [RSF_NUM_VOQ-1:0] busy_d;
  wire sum_perr;
  wire [RSF_NUM_VOQ-1:0] busy;

  assign {busy, voq_sched, voq_nonempty} = sum_q;

  always @* begin
    nonempty_d = voq_nonempty;
    sched_d = voq_sched;
    busy_d = busy;
    if (s1_valid) begin
      nonempty_d[s1_voq] = !last_cell;
      sched_d[s1_voq] = !last_cell & tab_new[TabSched];
    end
    if (s1_valid && s1_kind == KindPop) begin
      busy_d[s1_voq] = !s1_eop;
    end
    if (go_granted) begin
      busy_d[go_q[GoVoqLo+:RSF_VOQ_W]] = 1'b1;
    end
  end

  rsf_preg #(
      .WIDTH(SumW)
  ) u_summary (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({busy_d, sched_d, nonempty_d}),
      .q    (sum_q),
      .err  (sum_perr)
  );

  // Flush walk. A queue of a removed destination is flushed whole, a queue
  // of a lost peer only while its head is a credit packet. Steps are two
  // cycles apart so that each sees the head, count and flags of the last.
  wire [RSF_NUM_VOQ-1:0] flush_req;
  wire flush_any;
  wire [RSF_VOQ_W-1:0] arb_voq;
  wire [RSF_VOQ_W:0] cand_q;
  wire cand_perr;
  wire arb_perr;
  wire cool_q;
  wire cool_perr;

  generate
    for (v = 0; v < RSF_NUM_VOQ; v = v + 1) begin : g_flush
      localparam integer Dest = v / RSF_NUM_CLASSES;
      localparam [RSF_EPCNT_W-1:0] DestIndex = Dest[RSF_EPCNT_W-1:0];
      wire removed;
      wire pending;

      assign removed = DestIndex >= csr_ep_count;
      assign pending = go_q[GoValid] & (go_q[GoVoqLo+:RSF_VOQ_W] == v);
      assign flush_req[v] = voq_nonempty[v] & !busy[v] & !pending
          & (removed | (peer_lost[Dest] & !voq_sched[v]));
    end
  endgenerate

  /* verilator lint_off PINCONNECTEMPTY */
  rsf_rr_arb #(
      .N    (RSF_NUM_VOQ),
      .IDX_W(RSF_VOQ_W)
  ) u_flush_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .lat      (lat),
      .req      (flush_req),
      .advance  (flush_go),
      .grant    (),
      .grant_idx(arb_voq),
      .any      (flush_any),
      .err      (arb_perr)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The arbiter's pick is registered and checked again against the current
  // flags before the step. A go asked for in this very cycle holds it too.
  rsf_preg #(
      .WIDTH(RSF_VOQ_W + 1)
  ) u_cand (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({arb_voq, flush_any}),
      .q    (cand_q),
      .err  (cand_perr)
  );

  assign flush_voq = cand_q[RSF_VOQ_W:1];
  assign flush_go = flush_allow & !app_pending & cand_q[0] & flush_req[flush_voq] & !cool_q
      & !(go_valid & (go_voq == flush_voq));

  rsf_preg #(
      .WIDTH(1)
  ) u_cool (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (flush_go),
      .q    (cool_q),
      .err  (cool_perr)
  );

  assign err = s1_perr | (|head_perr) | (|tail_perr) | (|cells_perr) | fwd_perr | upd_perr
      | go_perr | sum_perr | arb_perr | cool_perr | cand_perr | read_ok_perr;

endmodule
