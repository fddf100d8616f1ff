// Source side of the credit protocol. The table holds one word per peer with
// the flow words of its four classes, so the four grant lanes of a control
// cell are applied in one pass, and every other request changes one class's
// quarter. A four-stage pipeline serves one request per cycle: the request
// is registered, the word is read, decoded and registered, the new word is
// computed with forwarding from the three words still on their way into the
// RAM, and then written back with the request lanes of its four flows. A
// packet go from spr always wins the arbiter, so its answer comes exactly
// four cycles after the request.
module rsf_crd_src (
    clk,
    rst_n,
    lat,
    tv_req,
    run,
    clear,
    csr_class_mode,
    csr_ep_count,
    csr_peer_en,
    ing_voq_upd_valid,
    ing_voq_upd_voq,
    ing_voq_upd_cells,
    ing_voq_upd_head_len,
    ing_voq_upd_head_sched,
    ing_voq_upd_head_new,
    ing_voq_upd_next_len,
    ing_voq_upd_flush_sop,
    ing_voq_nonempty,
    spr_go_valid,
    spr_go_voq,
    crd_go_done,
    crd_go_ok,
    crd_go_seq,
    crd_go_len,
    crd_voq_elig,
    crd_voq_more,
    crd_voq_flush_wait,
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

  // Flow word, four to a peer word
  localparam integer FlowW = 55;
  localparam integer WordW = RSF_NUM_CLASSES * FlowW;

  // Grant lane: {valid, resync, epoch, limit}
  localparam integer GntW = 2 + RSF_EPOCH_W + RSF_SEQ_W;

  // Request lane: {credit, sync, epoch, backlog, next, end}
  localparam integer ReqW = 2 + RSF_EPOCH_W + 3 * RSF_SEQ_W;

  // VOQ update: {head_new, next_len, head_sched, head_len, cells}
  localparam integer IngW = 2 + 2 * RSF_SIZE_W + RSF_VOQ_CNT_W;

  // The payload is a VOQ update or the four grant lanes of a control cell,
  // which are the wider.
  localparam integer PayloadW = RSF_NUM_CLASSES * GntW;
  localparam integer ArgW = RSF_CLASS_W + PayloadW;

  localparam [2:0] OpGo = 3'd1;
  localparam [2:0] OpIng = 3'd2;
  localparam [2:0] OpGrant = 3'd3;

  // request: {valid, op, peer, class, payload}
  localparam integer ReqStageW = 1 + 3 + RSF_EP_W + ArgW;

  input wire clk;
  input wire rst_n;
  input wire lat;
  input wire tv_req;
  input wire run;
  input wire clear;
  input wire [RSF_NUM_CLASSES*RSF_MODE_W-1:0] csr_class_mode;
  input wire [RSF_EPCNT_W-1:0] csr_ep_count;
  input wire [RSF_NUM_EP-1:0] csr_peer_en;
  input wire ing_voq_upd_valid;
  input wire [RSF_VOQ_W-1:0] ing_voq_upd_voq;
  input wire [RSF_VOQ_CNT_W-1:0] ing_voq_upd_cells;
  input wire [RSF_SIZE_W-1:0] ing_voq_upd_head_len;
  input wire ing_voq_upd_head_sched;
  input wire ing_voq_upd_head_new;
  input wire [RSF_SIZE_W-1:0] ing_voq_upd_next_len;
  input wire ing_voq_upd_flush_sop;
  input wire [RSF_NUM_VOQ-1:0] ing_voq_nonempty;
  input wire spr_go_valid;
  input wire [RSF_VOQ_W-1:0] spr_go_voq;
  output wire crd_go_done;
  output wire crd_go_ok;
  output wire [RSF_SEQ_W-1:0] crd_go_seq;
  output wire [RSF_SIZE_W-1:0] crd_go_len;
  output wire [RSF_NUM_VOQ-1:0] crd_voq_elig;
  output wire [RSF_NUM_VOQ-1:0] crd_voq_more;
  output wire [RSF_NUM_VOQ-1:0] crd_voq_flush_wait;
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
  wire                                  scan_active;
  wire                                  scan_init;
  wire                                  idle_slot;
  wire                                  refresh_turn;
  wire [                  RSF_EP_W-1:0] refresh_idx;
  wire [                 ReqStageW-1:0] s0_d;

  // Pipeline
  wire [                 ReqStageW-1:0] s2_q;
  wire [                           1:0] ecc_q;

  // Compute
  wire                                  s2_valid;
  wire [                           2:0] s2_op;
  wire [                  RSF_EP_W-1:0] s2_peer;
  wire [               RSF_CLASS_W-1:0] s2_class;
  wire [                  PayloadW-1:0] s2_payload;
  wire [                     WordW-1:0] s2_cur;
  wire [                     WordW-1:0] s2_new;
  wire                                  s2_write;
  wire [           RSF_NUM_CLASSES-1:0] flow_fresh_n;
  wire [           RSF_NUM_CLASSES-1:0] flow_go_ok;
  wire [           RSF_NUM_CLASSES-1:0] flow_trigger;
  wire [ RSF_NUM_CLASSES*RSF_SEQ_W-1:0] flow_next;
  wire [RSF_NUM_CLASSES*RSF_SIZE_W-1:0] flow_charge;
  wire [               RSF_NUM_VOQ-1:0] fresh_q;
  wire [               RSF_NUM_VOQ-1:0] fresh_d;
  wire [      1+RSF_SEQ_W+RSF_SIZE_W:0] go_q;
  wire [      1+RSF_SEQ_W+RSF_SIZE_W:0] go_d;

  // Write-back, {write, peer, word}
  localparam integer HistW = 1 + RSF_EP_W + WordW;
  wire [        HistW-1:0] s3_q;
  wire                     s3_valid_q;
  wire [     RSF_EP_W-1:0] s3_peer;
  wire [        WordW-1:0] s3_word;

  wire [              3:0] reg_err;
  wire                     parity_go_err;
  wire [              1:0] tx_ecc_q;
  wire [RSF_NUM_CLASSES:0] cmp_err;

  // Outputs we do not need at this site
  /* verilator lint_off UNUSEDSIGNAL */
  wire [              1:0] unused_ram_double;
  wire                     unused_s3_write;
  /* verilator lint_on UNUSEDSIGNAL */

  // Read only by the testbenches
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    ReqStageW-1:0] s0_q;
  wire [    ReqStageW-1:0] s1_q;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar v;

  // A destination removed from service gets no go. Past a smaller endpoint
  // count rsf_ing is flushing its queues one cell at a time, and a go would
  // start a packet in the middle. With its PEER_EN bit clear its packets
  // wait for the bit.
  wire [RSF_NUM_VOQ-1:0] voq_removed;

  generate
    for (v = 0; v < RSF_NUM_VOQ; v = v + 1) begin : g_removed
      localparam integer Dest = v / RSF_NUM_CLASSES;
      localparam [RSF_EPCNT_W-1:0] DestIndex = Dest[RSF_EPCNT_W-1:0];
      assign voq_removed[v] = (DestIndex >= csr_ep_count) || !csr_peer_en[Dest];
    end
  endgenerate

  // A head whose first cell rsf_ing has flushed may still look chargeable
  // here until the update of that step is computed. From the update's entry
  // into our queue until then, a go for the VOQ is refused, and rsf_ing holds
  // further steps of it.
  wire [RSF_NUM_VOQ-1:0] flush_wait_q;
  wire [RSF_NUM_VOQ-1:0] flush_wait_d;
  wire                   flush_wait_perr;

  generate
    for (v = 0; v < RSF_NUM_VOQ; v = v + 1) begin : g_flush_wait
      localparam [RSF_VOQ_W-1:0] Voq = v[RSF_VOQ_W-1:0];
      wire enter;
      wire leave;

      assign enter = ing_voq_upd_valid && !ing_overflow && ing_voq_upd_flush_sop &&
                     (ing_voq_upd_voq == Voq);
      assign leave = s2_valid && (s2_op == OpIng) && s2_payload[IngW] && ({s2_peer, s2_class} == Voq);
      assign flush_wait_d[v] = enter || (flush_wait_q[v] && !leave);
    end
  endgenerate

  rsf_preg #(
      .WIDTH(RSF_NUM_VOQ)
  ) u_flush_wait (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (flush_wait_d),
      .q    (flush_wait_q),
      .err  (flush_wait_perr)
  );

  assign crd_voq_flush_wait = flush_wait_q;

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
      .ing_voq_upd_flush_sop (ing_voq_upd_flush_sop),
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

  // peer table
  assign s2_valid = s2_q[ReqStageW-1];
  assign s2_op = s2_q[ReqStageW-2-:3];
  assign s2_peer = s2_q[ArgW+:RSF_EP_W];
  assign s2_class = s2_q[PayloadW+:RSF_CLASS_W];
  assign s2_payload = s2_q[PayloadW-1:0];

  rsf_crd_table #(
      .IDX_W (RSF_EP_W),
      .ARG_W (ArgW),
      .WORD_W(WordW),
      .LOW_W (FlowW),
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

  // Flow rules, one copy per class. A grant pass hits all four flows of the
  // peer, and every other request only the flow of its class.
  genvar k;
  generate
    for (k = 0; k < RSF_NUM_CLASSES; k = k + 1) begin : g_flow
      localparam [RSF_CLASS_W-1:0] Class = k;
      wire [RSF_MODE_W-1:0] mode;

      assign mode = csr_class_mode[k*RSF_MODE_W+:RSF_MODE_W];

      rsf_crd_src_flow u_flow (
          .clk       (clk),
          .rst_n     (rst_n),
          .lat       (lat),
          .tv_req    (tv_req),
          .run       (run),
          .valid     (s2_valid),
          .op        (s2_op),
          .hit       ((s2_op == OpGrant) || (s2_class == Class)),
          .credit    ((mode == RSF_MODE_GC) || (mode == RSF_MODE_BE)),
          .removed   (voq_removed[{s2_peer, Class}] | flush_wait_q[{s2_peer, Class}]),
          .fresh     (fresh_q[{s2_peer, Class}]),
          .cur       (s2_cur[k*FlowW+:FlowW]),
          .ing_arg   (s2_payload[IngW-1:0]),
          .gnt       (s2_payload[k*GntW+:GntW]),
          .new_word  (s2_new[k*FlowW+:FlowW]),
          .fresh_n   (flow_fresh_n[k]),
          .go_ok     (flow_go_ok[k]),
          .trigger   (flow_trigger[k]),
          .cur_next  (flow_next[k*RSF_SEQ_W+:RSF_SEQ_W]),
          .charge_len(flow_charge[k*RSF_SIZE_W+:RSF_SIZE_W]),
          .tvec_err  (cmp_err[k])
      );
    end
  endgenerate

  // A go that is refused leaves the word as it is.
  assign s2_write = s2_valid && ((s2_op != OpGo) || (|flow_go_ok));

  generate
    for (v = 0; v < RSF_NUM_VOQ; v = v + 1) begin : g_fresh
      localparam integer Dest = v / RSF_NUM_CLASSES;
      localparam [RSF_EP_W-1:0] Peer = Dest[RSF_EP_W-1:0];
      assign fresh_d[v] = (s2_valid && (s2_peer == Peer)) ?
          flow_fresh_n[v%RSF_NUM_CLASSES] : fresh_q[v];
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
  assign go_d = {
    s2_valid && (s2_op == OpGo),
    |flow_go_ok,
    flow_next[s2_class*RSF_SEQ_W+:RSF_SEQ_W],
    flow_charge[s2_class*RSF_SIZE_W+:RSF_SIZE_W]
  };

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
  assign s3_peer = s3_q[WordW+:RSF_EP_W];
  assign s3_word = s3_q[WordW-1:0];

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
      .s2_trigger      (|flow_trigger),
      .s2_peer         (s2_peer),
      .s3_valid        (s3_valid_q),
      .s3_peer         (s3_peer),
      .s3_word         (s3_word),
      .crd_voq_elig    (crd_voq_elig),
      .crd_voq_more    (crd_voq_more),
      .tx_rd_en        (tx_rd_en),
      .tx_rd_addr      (tx_rd_addr),
      .tx_rd_data      (tx_rd_data),
      .trigger_valid   (trigger_valid),
      .trigger_peer    (trigger_peer),
      .ecc_q           (tx_ecc_q),
      .parity_err      (reg_err[3]),
      .tvec_err        (cmp_err[RSF_NUM_CLASSES])
  );

  assign parity_err = (|reg_err) | parity_go_err | flush_wait_perr;
  assign tvec_err   = |cmp_err;

  assign ecc1_err   = ecc_q[1] || tx_ecc_q[1];
  assign ecc2_err   = ecc_q[0] || tx_ecc_q[0];

endmodule
