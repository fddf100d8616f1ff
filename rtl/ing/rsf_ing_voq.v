// State of the 64 ingress VOQs: head, tail, cell count and head packet.
// A pop decrements the count and steps the position in the head packet in
// its own cycle, the head pointer follows one cycle later from the link RAM,
// and an append of a whole packet moves the tail or, on an empty queue, loads
// the head as well. Each queue is one parity register.
module rsf_ing_voq (
    clk,
    rst_n,
    lat,
    pop_valid,
    pop_voq,
    pop_head,
    pop_last,
    pop_sop,
    pop_eop,
    pop_size,
    adv_valid,
    adv_voq,
    adv_next,
    adv_load,
    adv_len,
    adv_bytes,
    adv_sched,
    app_valid,
    app_voq,
    app_head,
    app_tail,
    app_len,
    app_bytes,
    app_sched,
    app_empty,
    app_old_tail,
    voq_cells,
    voq_head_len,
    voq_head_sched,
    err
);

  `include "rsf_params.vh"

  localparam integer PosW = 5;
  localparam integer HeadLo = 0;
  localparam integer TailLo = HeadLo + RSF_CBUF_AW;
  localparam integer CellsLo = TailLo + RSF_CBUF_AW;
  localparam integer LenLo = CellsLo + RSF_VOQ_CNT_W;
  localparam integer BytesLo = LenLo + RSF_SIZE_W;
  localparam integer PosLo = BytesLo + RSF_SIZE_W;
  localparam integer SchedBit = PosLo + PosW;
  localparam integer StateW = SchedBit + 1;

  input wire clk;
  input wire rst_n;
  input wire lat;

  input wire pop_valid;
  input wire [RSF_VOQ_W-1:0] pop_voq;
  output wire [RSF_CBUF_AW-1:0] pop_head;
  output wire pop_last;
  output wire pop_sop;
  output wire pop_eop;
  output wire [RSF_SIZE_W-1:0] pop_size;

  input wire adv_valid;
  input wire [RSF_VOQ_W-1:0] adv_voq;
  input wire [RSF_CBUF_AW-1:0] adv_next;
  input wire adv_load;
  input wire [RSF_SIZE_W-1:0] adv_len;
  input wire [RSF_SIZE_W-1:0] adv_bytes;
  input wire adv_sched;

  input wire app_valid;
  input wire [RSF_VOQ_W-1:0] app_voq;
  input wire [RSF_CBUF_AW-1:0] app_head;
  input wire [RSF_CBUF_AW-1:0] app_tail;
  input wire [RSF_SIZE_W-1:0] app_len;
  input wire [RSF_SIZE_W-1:0] app_bytes;
  input wire app_sched;
  output wire app_empty;
  output wire [RSF_CBUF_AW-1:0] app_old_tail;

  output wire [RSF_NUM_VOQ*RSF_VOQ_CNT_W-1:0] voq_cells;
  output wire [RSF_NUM_VOQ*RSF_SIZE_W-1:0] voq_head_len;
  output wire [RSF_NUM_VOQ-1:0] voq_head_sched;
  output wire err;

  wire [RSF_NUM_VOQ*RSF_CBUF_AW-1:0] head_bus;
  wire [RSF_NUM_VOQ*RSF_CBUF_AW-1:0] tail_bus;
  wire [       RSF_NUM_VOQ*PosW-1:0] pos_bus;
  wire [ RSF_NUM_VOQ*RSF_SIZE_W-1:0] bytes_bus;
  wire [            RSF_NUM_VOQ-1:0] empty_vec;
  wire [            RSF_NUM_VOQ-1:0] voq_err;

  genvar v;
  generate
    for (v = 0; v < RSF_NUM_VOQ; v = v + 1) begin : g_voq
      wire [       StateW-1:0] state_q;
      reg  [       StateW-1:0] state_d;
      wire [  RSF_CBUF_AW-1:0] head_q;
      wire [  RSF_CBUF_AW-1:0] tail_q;
      wire [RSF_VOQ_CNT_W-1:0] cells_q;
      wire [   RSF_SIZE_W-1:0] len_q;
      wire [   RSF_SIZE_W-1:0] bytes_q;
      wire [         PosW-1:0] pos_q;
      wire                     sched_q;
      wire                     sel_pop;
      wire                     sel_adv;
      wire                     sel_app;
      wire                     head_eop;
      wire                     to_empty;

      assign head_q   = state_q[HeadLo+:RSF_CBUF_AW];
      assign tail_q   = state_q[TailLo+:RSF_CBUF_AW];
      assign cells_q  = state_q[CellsLo+:RSF_VOQ_CNT_W];
      assign len_q    = state_q[LenLo+:RSF_SIZE_W];
      assign bytes_q  = state_q[BytesLo+:RSF_SIZE_W];
      assign pos_q    = state_q[PosLo+:PosW];
      assign sched_q  = state_q[SchedBit];

      assign sel_pop  = pop_valid & (pop_voq == v);
      assign sel_adv  = adv_valid & (adv_voq == v);
      assign sel_app  = app_valid & (app_voq == v);
      assign head_eop = ({1'b0, pos_q} + 1'b1) == len_q;

      // A pop of the last cell in the same cycle leaves the queue empty
      assign to_empty = cells_q == {{(RSF_VOQ_CNT_W - 1) {1'b0}}, sel_pop};

      always @* begin
        state_d = state_q;

        if (sel_pop) begin
          state_d[PosLo+:PosW] = head_eop ? {PosW{1'b0}} : pos_q + 1'b1;
        end

        if (sel_adv) begin
          state_d[HeadLo+:RSF_CBUF_AW] = adv_next;
          if (adv_load) begin
            state_d[LenLo+:RSF_SIZE_W]   = adv_len;
            state_d[BytesLo+:RSF_SIZE_W] = adv_bytes;
            state_d[SchedBit]            = adv_sched;
          end
        end

        if (sel_app) begin
          state_d[TailLo+:RSF_CBUF_AW] = app_tail;
          if (to_empty) begin
            state_d[HeadLo+:RSF_CBUF_AW] = app_head;
            state_d[LenLo+:RSF_SIZE_W]   = app_len;
            state_d[BytesLo+:RSF_SIZE_W] = app_bytes;
            state_d[PosLo+:PosW]         = {PosW{1'b0}};
            state_d[SchedBit]            = app_sched;
          end
        end

        state_d[CellsLo+:RSF_VOQ_CNT_W] = cells_q
            + (sel_app ? {{(RSF_VOQ_CNT_W - RSF_SIZE_W) {1'b0}}, app_len} : {RSF_VOQ_CNT_W{1'b0}})
            - {{(RSF_VOQ_CNT_W - 1) {1'b0}}, sel_pop};
      end

      rsf_preg #(
          .WIDTH(StateW)
      ) u_state (
          .clk  (clk),
          .rst_n(rst_n),
          .lat  (lat),
          .en   (1'b1),
          .d    (state_d),
          .q    (state_q),
          .err  (voq_err[v])
      );

      assign head_bus[v*RSF_CBUF_AW+:RSF_CBUF_AW]      = head_q;
      assign tail_bus[v*RSF_CBUF_AW+:RSF_CBUF_AW]      = tail_q;
      assign pos_bus[v*PosW+:PosW]                     = pos_q;
      assign bytes_bus[v*RSF_SIZE_W+:RSF_SIZE_W]       = bytes_q;
      assign empty_vec[v]                              = to_empty;
      assign voq_cells[v*RSF_VOQ_CNT_W+:RSF_VOQ_CNT_W] = cells_q;
      assign voq_head_len[v*RSF_SIZE_W+:RSF_SIZE_W]    = len_q;
      assign voq_head_sched[v]                         = sched_q;
    end
  endgenerate

  // Head cell of the popped queue
  wire [RSF_VOQ_CNT_W-1:0] pop_cells;
  wire [RSF_SIZE_W-1:0] pop_len;
  wire [RSF_SIZE_W-1:0] pop_bytes;
  wire [PosW-1:0] pop_pos;

  assign pop_head     = head_bus[pop_voq*RSF_CBUF_AW+:RSF_CBUF_AW];
  assign pop_cells    = voq_cells[pop_voq*RSF_VOQ_CNT_W+:RSF_VOQ_CNT_W];
  assign pop_len      = voq_head_len[pop_voq*RSF_SIZE_W+:RSF_SIZE_W];
  assign pop_bytes    = bytes_bus[pop_voq*RSF_SIZE_W+:RSF_SIZE_W];
  assign pop_pos      = pos_bus[pop_voq*PosW+:PosW];

  assign pop_last     = pop_cells == {{(RSF_VOQ_CNT_W - 1) {1'b0}}, 1'b1};
  assign pop_sop      = pop_pos == {PosW{1'b0}};
  assign pop_eop      = ({1'b0, pop_pos} + 1'b1) == pop_len;
  assign pop_size     = pop_eop ? pop_bytes : (pop_sop ? pop_len : {RSF_SIZE_W{1'b0}});

  // Tail of the queue being appended
  assign app_empty    = empty_vec[app_voq];
  assign app_old_tail = tail_bus[app_voq*RSF_CBUF_AW+:RSF_CBUF_AW];

  assign err          = |voq_err;

endmodule
