// Free list, spare cells and link RAM of the ingress buffer. Every cell has
// a link word under SECDED with its next pointer and, in the last cell of a
// packet, the descriptor of the packet behind it. The free list hands out two
// spare cells ahead of the write stage, and pops, flush steps and dropped
// packets give cells back at its tail.
module rsf_ing_link (
    clk,
    rst_n,
    lat,
    run,
    in_init,
    init_index,
    pop,
    flush_go,
    pop_head,
    flush_head,
    peek_want,
    peek_addr,
    peek_read,
    ws_store,
    ws_link,
    ws_append,
    ws_drop,
    app_empty,
    app_old_tail,
    pkt_head,
    pkt_tail,
    pkt_len,
    ent_bytes,
    ent_sched,
    spare0_q,
    spare_count_q,
    free_cells,
    link_next,
    link_len,
    link_bytes,
    link_sched,
    link_single,
    link_double,
    link_bad,
    err
);

  `include "rsf_params.vh"

  localparam integer CellCntW = 6;
  localparam integer SpareCntW = 2;
  localparam integer CheckW = 8;
  localparam integer SecdedW = 64;
  localparam integer LastCellIndex = RSF_CBUF_CELLS - 1;
  localparam [RSF_CBUF_AW-1:0] LastCell = LastCellIndex[RSF_CBUF_AW-1:0];
  localparam [RSF_VOQ_CNT_W-1:0] AllCells = RSF_CBUF_CELLS[RSF_VOQ_CNT_W-1:0];
  localparam [SpareCntW-1:0] SparesFull = 2;
  localparam [SpareCntW-1:0] SpareOne = 1;
  localparam [RSF_VOQ_CNT_W-1:0] AllocMinFree = 2;

  input wire clk;
  input wire rst_n;
  input wire lat;
  input wire run;
  input wire in_init;
  input wire [RSF_CBUF_AW-1:0] init_index;

  input wire pop;
  input wire flush_go;
  input wire [RSF_CBUF_AW-1:0] pop_head;
  input wire [RSF_CBUF_AW-1:0] flush_head;
  input wire peek_want;
  input wire [RSF_CBUF_AW-1:0] peek_addr;
  output wire peek_read;

  input wire ws_store;
  input wire ws_link;
  input wire ws_append;
  input wire ws_drop;
  input wire app_empty;
  input wire [RSF_CBUF_AW-1:0] app_old_tail;
  input wire [RSF_CBUF_AW-1:0] pkt_head;
  input wire [RSF_CBUF_AW-1:0] pkt_tail;
  input wire [CellCntW-1:0] pkt_len;
  input wire [RSF_SIZE_W-1:0] ent_bytes;
  input wire ent_sched;

  output wire [RSF_CBUF_AW-1:0] spare0_q;
  output wire [SpareCntW-1:0] spare_count_q;
  output wire [RSF_VOQ_CNT_W-1:0] free_cells;
  output wire [RSF_CBUF_AW-1:0] link_next;
  output wire [RSF_SIZE_W-1:0] link_len;
  output wire [RSF_SIZE_W-1:0] link_bytes;
  output wire link_sched;
  output wire link_single;
  output wire link_double;
  output wire link_bad;
  output wire err;

  // Link word, low bits first: next pointer, the descriptor of the packet
  // that starts at next (written only into a packet's last cell) and 8 check
  // bits. The length is kept whole, not less one, because it goes straight
  // into the VOQ table on the tight stage-1 path.
  // The Hsiao (72,64) code runs on the word zero-extended to 64 bits, and a
  // correction that lands in the zero bits is reported as uncorrectable.
  localparam integer LinkNextLo = 0;
  localparam integer LinkLenLo = LinkNextLo + RSF_CBUF_AW;
  localparam integer LinkBytesLo = LinkLenLo + RSF_SIZE_W;
  localparam integer LinkSched = LinkBytesLo + RSF_SIZE_W;
  localparam integer LinkDescW = LinkSched + 1;
  localparam integer LinkDataW = RSF_LINK_W - CheckW;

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
  wire [RSF_CBUF_AW-1:0] spare1_q;
  wire [RSF_VOQ_CNT_W-1:0] free_count_q;
  wire alloc_busy_q;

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
  assign link_bad    = link_double_raw | link_junk;
  assign link_next   = link_fixed[LinkNextLo+:RSF_CBUF_AW];
  assign link_len    = link_fixed[LinkLenLo+:RSF_SIZE_W];
  assign link_bytes  = link_fixed[LinkBytesLo+:RSF_SIZE_W];
  assign link_sched  = link_fixed[LinkSched];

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

  // The look-ahead walk takes the port last. Its reads are left out of the
  // error flags, because the pop of the same cell reports them.
  assign peek_read = peek_want & !pop & !flush_go & !alloc_issue;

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

  // Pointers, count and spares have their own parity, which keeps a wide
  // parity tree off the count adder.
  localparam integer PtrW = FreeCountLo;
  localparam integer CountW = Spare0Lo - FreeCountLo;
  localparam integer SpareW = FreeW - Spare0Lo;
  localparam [FreeW-1:0] ResetShifted = FreeReset >> FreeCountLo;
  localparam [CountW-1:0] CountReset = ResetShifted[CountW-1:0];
  localparam [PtrW-1:0] PtrReset = FreeReset[PtrW-1:0];

  wire [2:0] free_perrs;

  rsf_preg #(
      .WIDTH      (PtrW),
      .RESET_VALUE(PtrReset)
  ) u_free (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (free_d[FreeHeadLo+:PtrW]),
      .q    (free_q[FreeHeadLo+:PtrW]),
      .err  (free_perrs[0])
  );

  rsf_preg #(
      .WIDTH      (CountW),
      .RESET_VALUE(CountReset)
  ) u_free_count (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (free_d[FreeCountLo+:CountW]),
      .q    (free_q[FreeCountLo+:CountW]),
      .err  (free_perrs[1])
  );

  rsf_preg #(
      .WIDTH(SpareW)
  ) u_spare (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (free_d[Spare0Lo+:SpareW]),
      .q    (free_q[Spare0Lo+:SpareW]),
      .err  (free_perrs[2])
  );

  assign free_perr = |free_perrs;

  // A link read was issued last cycle
  wire link_read_perr;

  rsf_preg #(
      .WIDTH(1)
  ) u_link_read (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (pop | flush_go | alloc_issue),
      .q    (link_read_q),
      .err  (link_read_perr)
  );

  // Link RAM, port A reads and port B writes. The append has an encoder of
  // its own, so the empty check of its VOQ only picks the word at the end.
  reg other_write;
  reg [RSF_CBUF_AW-1:0] other_addr;
  reg [LinkDataW-1:0] other_word;
  wire [CheckW-1:0] other_check;
  wire append_write;
  reg [LinkDataW-1:0] append_word;
  wire [CheckW-1:0] append_check;
  wire b_write;
  wire [RSF_CBUF_AW-1:0] b_addr;
  wire [RSF_LINK_W-1:0] b_wdata;

  always @* begin
    other_write = 1'b0;
    other_addr  = free_tail_q;
    other_word  = {LinkDataW{1'b0}};
    if (in_init) begin
      other_write = 1'b1;
      other_addr = init_index;
      other_word[LinkNextLo+:RSF_CBUF_AW] = init_index + 1'b1;
    end else if (pop) begin
      other_write = 1'b1;
      other_addr = free_tail_q;
      other_word[LinkNextLo+:RSF_CBUF_AW] = pop_head;
    end else if (flush_go) begin
      other_write = 1'b1;
      other_addr = free_tail_q;
      other_word[LinkNextLo+:RSF_CBUF_AW] = flush_head;
    end else if (ws_link) begin
      other_write = 1'b1;
      other_addr = spare0_q;
      other_word[LinkNextLo+:RSF_CBUF_AW] = spare1_q;
    end else if (ws_drop) begin
      other_write = 1'b1;
      other_addr = free_tail_q;
      other_word[LinkNextLo+:RSF_CBUF_AW] = pkt_head;
    end
  end

  // An append never meets the other writes, because it takes the write stage
  always @* begin
    append_word = {LinkDataW{1'b0}};
    append_word[LinkNextLo+:RSF_CBUF_AW] = pkt_head;
    append_word[LinkLenLo+:RSF_SIZE_W] = pkt_len;
    append_word[LinkBytesLo+:RSF_SIZE_W] = ent_bytes;
    append_word[LinkSched] = ent_sched;
  end

  assign append_write = ws_append & !app_empty;

  rsf_secded_enc u_link_enc (
      .data ({{(SecdedW - LinkDataW) {1'b0}}, other_word}),
      .lat  (lat),
      .check(other_check)
  );

  rsf_secded_enc u_append_enc (
      .data ({{(SecdedW - LinkDataW) {1'b0}}, append_word}),
      .lat  (lat),
      .check(append_check)
  );

  assign b_write = append_write | other_write;
  assign b_addr  = append_write ? app_old_tail : other_addr;
  assign b_wdata = append_write ? {append_check, append_word} : {other_check, other_word};

  // Port B only writes
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RSF_LINK_W-1:0] link_b_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  rsf_ram_2p #(
      .DEPTH (RSF_CBUF_CELLS),
      .WIDTH (RSF_LINK_W),
      .ADDR_W(RSF_CBUF_AW)
  ) u_link_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .a_en   (pop | flush_go | alloc_issue | peek_read),
      .a_we   (1'b0),
      .a_addr (pop ? pop_head : (flush_go ? flush_head : (peek_read ? peek_addr : alloc_addr))),
      .a_wdata({RSF_LINK_W{1'b0}}),
      .a_rdata(link_rdata),
      .b_en   (b_write),
      .b_we   (1'b1),
      .b_addr (b_addr),
      .b_wdata(b_wdata),
      .b_rdata(link_b_rdata)
  );

  assign err = free_perr | link_read_perr;

endmodule
