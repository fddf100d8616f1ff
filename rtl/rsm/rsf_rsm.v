// Reassembly and host egress port.
// Released cells of the credit classes are chained per window through a link
// RAM until the EOP cell completes the packet, which then joins a queue of
// packets. The output engine walks each queued packet, reads its cells from
// the resequencing memory one cell ahead and offers their beats, or frees
// them unsent when the packet was dropped. Scheduled cells cut in between
// those beats at their exact cycle, and every beat leaves the output register.
module rsf_rsm (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         csr_enable,
    input  wire [ 15:0] csr_sched_timeout,
    input  wire [ 47:0] cal_time,
    input  wire         rob_rel_valid,
    input  wire [  5:0] rob_rel_win,
    input  wire [  8:0] rob_rel_addr,
    input  wire         rob_rel_sop,
    input  wire         rob_rel_eop,
    input  wire [  5:0] rob_rel_size,
    input  wire         rob_rel_null,
    input  wire         rob_rel_flush,
    input  wire [  2:0] rob_rel_epoch,
    output wire         rsm_rel_ready,
    input  wire         rob_sched_valid,
    input  wire [  3:0] rob_sched_src,
    input  wire [  1:0] rob_sched_class,
    input  wire [ 11:0] rob_sched_seq,
    input  wire         rob_sched_sop,
    input  wire         rob_sched_eop,
    input  wire [  5:0] rob_sched_size,
    input  wire         rob_sched_uncorr,
    input  wire [511:0] rob_sched_data,
    output wire         rsm_rd_valid,
    output wire [  8:0] rsm_rd_addr,
    input  wire         rob_rd_ready,
    input  wire         rob_rd_valid,
    input  wire [511:0] rob_rd_data,
    input  wire         rob_rd_uncorr,
    output wire         rsm_free_valid,
    output wire [  8:0] rsm_free_addr,
    output wire [  5:0] rsm_free_win,
    output wire [  2:0] rsm_free_epoch,
    output wire [127:0] m_axis_tdata,
    output wire [ 15:0] m_axis_tkeep,
    output wire         m_axis_tlast,
    output wire [  3:0] m_axis_tid,
    output wire [  1:0] m_axis_tdest,
    output wire [  2:0] m_axis_tuser,
    output wire         m_axis_tvalid,
    input  wire         m_axis_tready,
    output wire [  6:0] rsm_drop_evt,
    output wire         rsm_pkt_out_evt,
    output wire [  6:0] rsm_chk,
    input  wire         sm_kill,
    input  wire         sm_latent,
    input  wire         sm_tv_req
);

  // Shared constants, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  `include "rsf_drop.vh"
  `include "rsf_fsm_codes.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Window modes
  localparam [1:0] ModeIdle = 2'd0;
  localparam [1:0] ModePacket = 2'd1;
  localparam [1:0] ModeDiscard = 2'd2;

  // Window state {mode, epoch, length, count, head, tail}
  localparam integer CountW = RSF_SIZE_W;
  localparam integer WinStateW = 2 + RSF_EPOCH_W + 2 * CountW + 2 * RSF_ROB_AW;

  // Packet queue entry {drop, epoch, win, head, cells, size}
  localparam integer EntryW = 1 + RSF_EPOCH_W + RSF_WIN_W + RSF_ROB_AW + 2 * RSF_SIZE_W;
  localparam integer PktDepth = 8;
  localparam integer PktCntW = 4;

  // Link word, a shortened (64,56) code of the (72,64) SECDED
  localparam integer LinkDataW = 56;
  localparam integer SecdedW = 64;
  localparam integer SecdedCheckW = 8;

  // Output slots
  localparam integer NumSlots = 2;
  localparam integer SlotInfoW = RSF_EPOCH_W + RSF_WIN_W + RSF_ROB_AW + 2 + RSF_SIZE_W;
  localparam integer BeatIdxW = 2;
  localparam integer BeatW = RSF_AXIS_W;
  localparam integer KeepW = RSF_AXIS_KEEP_W;
  localparam integer BytesW = RSF_SIZE_W + 1;
  localparam [CountW-1:0] MaxCells = RSF_MAX_PKT_CELLS[CountW-1:0];
  localparam [CountW-1:0] MinMultiCells = 2;
  localparam [CountW-1:0] OneCell = 1;
  localparam [BytesW-1:0] FullCellBytes = RSF_CELL_BYTES[BytesW-1:0];
  localparam [1:0] SlotsFull = NumSlots[1:0];

  // Descriptor handling
  wire [RSF_NUM_WIN*WinStateW-1:0] win_state_bus;
  wire [          RSF_NUM_WIN-1:0] win_err;
  wire [            WinStateW-1:0] st;
  wire [                      1:0] st_mode;
  wire [          RSF_EPOCH_W-1:0] st_epoch;
  wire [               CountW-1:0] st_len;
  wire [               CountW-1:0] st_cnt;
  wire [           RSF_ROB_AW-1:0] st_head;
  wire [           RSF_ROB_AW-1:0] st_tail;
  wire [               CountW-1:0] cnt_next;
  wire [           RSF_ROB_AW-1:0] cells_left;
  wire                             gap_past_eop;
  reg  [                      1:0] new_mode;
  reg  [          RSF_EPOCH_W-1:0] new_epoch;
  reg  [          RSF_EPOCH_W-1:0] push_epoch;
  reg  [               CountW-1:0] new_len;
  reg  [               CountW-1:0] new_cnt;
  reg  [           RSF_ROB_AW-1:0] new_head;
  reg  [           RSF_ROB_AW-1:0] new_tail;
  reg                              push;
  reg                              push_drop;
  reg  [           RSF_ROB_AW-1:0] push_head;
  reg  [               CountW-1:0] push_cells;
  reg                              append;
  reg                              prestep;
  reg  [        RSF_RSM_NDROP-1:0] desc_drop;
  reg                              mode_bad;
  wire                             act;

  // Packet queue
  wire [               EntryW-1:0] pkt_wdata;
  wire [               EntryW-1:0] pkt_rdata;
  wire                             pkt_pop;
  wire                             pkt_full;
  wire                             pkt_empty;
  wire [              PktCntW-1:0] pkt_count;
  wire                             pkt_err;
  wire                             entry_drop;
  wire [          RSF_EPOCH_W-1:0] entry_epoch;
  wire [            RSF_WIN_W-1:0] entry_win;
  wire [           RSF_ROB_AW-1:0] entry_head;
  wire [               CountW-1:0] entry_cells;
  wire [           RSF_SIZE_W-1:0] entry_size;

  // Link RAM
  wire                             link_en;
  wire                             link_we;
  wire [           RSF_ROB_AW-1:0] link_addr;
  wire [            LinkDataW-1:0] link_wdata;
  wire [         SecdedCheckW-1:0] link_wcheck;
  wire [              SecdedW-1:0] link_rdata;
  wire [              SecdedW-1:0] link_fixed;
  wire                             link_single;
  wire                             link_double;
  wire                             link_bad;

  // Fetch engine
  wire [            RSF_FSM_W-1:0] fetch_state_q;
  reg  [            RSF_FSM_W-1:0] fetch_state_d;
  localparam integer FetchW = RSF_EPOCH_W + RSF_WIN_W + 2 * RSF_ROB_AW + CountW + RSF_SIZE_W + 4;
  wire [            FetchW-1:0] fetch_q;
  reg  [            FetchW-1:0] fetch_d;
  wire [       RSF_EPOCH_W-1:0] cur_epoch;
  wire [         RSF_WIN_W-1:0] cur_win;
  wire [        RSF_ROB_AW-1:0] cur_addr;
  wire [        RSF_ROB_AW-1:0] next_addr;
  wire [            CountW-1:0] cur_left;
  wire [        RSF_SIZE_W-1:0] cur_size;
  wire                          cur_first;
  wire                          issued;
  wire                          next_ok;
  wire                          link_rd_q;
  reg                           fetch_send;
  reg                           fetch_drop;
  reg                           fetch_start;
  reg                           fetch_fsm_err;
  wire                          cur_last;
  wire                          link_rd;
  wire                          rd_take;
  wire                          drop_free;
  wire                          issued_now;
  reg  [        RSF_ROB_AW-1:0] next_addr_d;
  reg                           next_ok_d;
  reg                           issued_d;
  reg                           cur_first_d;

  // Output slots
  wire [NumSlots*SlotInfoW-1:0] slot_info_q;
  reg  [NumSlots*SlotInfoW-1:0] slot_info_d;
  reg  [     RSF_CELL_BITS-1:0] slot_data_q      [0:NumSlots-1];
  reg  [          NumSlots-1:0] slot_uncorr_q;
  wire [          NumSlots-1:0] slot_filled_q;
  reg  [          NumSlots-1:0] slot_filled_d;
  wire [                   5:0] slot_ptr_q;
  reg  [                   5:0] slot_ptr_d;
  wire                          slot_wp;
  wire                          slot_fp;
  wire                          slot_rp;
  wire [                   1:0] slots_used;
  wire [          BeatIdxW-1:0] beat;
  wire                          abort_q;
  wire                          slot_free;
  wire [         SlotInfoW-1:0] head_info;
  wire [       RSF_EPOCH_W-1:0] head_epoch;
  wire [         RSF_WIN_W-1:0] head_win;
  wire [        RSF_ROB_AW-1:0] head_addr;
  wire                          head_first;
  wire                          head_last;
  wire [        RSF_SIZE_W-1:0] head_size;
  wire                          head_ready;
  wire                          head_uncorr;
  wire [            BytesW-1:0] head_bytes;
  wire [            BytesW-1:0] head_bytes_m1;
  wire [          BeatIdxW-1:0] last_beat;
  wire [            BytesW-1:0] beat_base;
  wire [            BytesW-1:0] beat_bytes;
  wire [               KeepW:0] keep_full;
  wire                          send_beats;
  wire                          out_ready;
  wire                          out_load;
  wire                          out_valid_q;
  wire                          out_valid_d;
  wire [             KeepW-1:0] credit_keep;
  wire                          credit_last;
  wire [             KeepW-1:0] out_keep_q;
  wire                          out_last_q;
  wire [          RSF_EP_W-1:0] out_id_q;
  wire [       RSF_CLASS_W-1:0] out_dest_q;
  wire [                   2:0] out_user_q;
  reg  [             BeatW-1:0] out_data_q;
  wire [                   1:0] out_err;

  // Scheduled path
  wire                          sched_beat_valid;
  wire [             BeatW-1:0] sched_beat_data;
  wire [             KeepW-1:0] sched_beat_keep;
  wire                          sched_beat_last;
  wire [          RSF_EP_W-1:0] sched_beat_id;
  wire [       RSF_CLASS_W-1:0] sched_beat_dest;
  wire [                   2:0] sched_beat_user;
  wire                          sched_gap;
  wire                          sched_no_sop;
  wire                          sched_length;
  wire                          sched_uncorr;
  wire                          sched_bp;
  wire                          sched_pkt_out;
  wire                          sched_chk_parity;
  wire                          sched_chk_tvec;
  wire [     RSF_RSM_NDROP-1:0] sched_drop;
  wire                          send_null;
  wire                          discard_cell;
  wire                          beat_take;
  wire                          beat_last;
  wire                          cell_done;
  wire                          out_enable;
  reg  [          BeatIdxW-1:0] beat_d;

  wire [                   4:0] ctl_err;

  // Descriptor handling, one per cycle, on the window state of rob_rel_win
  assign st = win_state_bus[rob_rel_win*WinStateW+:WinStateW];
  assign {st_mode, st_epoch, st_len, st_cnt, st_head, st_tail} = st;
  assign cnt_next = st_cnt + 1'b1;

  // A null carries the skipped count in its address field. When the skip
  // covers the open packet's EOP, the next packet's SOP may be gone too, so
  // we wait for a SOP instead of discarding that packet's cells uncounted.
  // A length of zero means the end of the discarded packet is not known.
  assign cells_left = {{(RSF_ROB_AW - CountW) {1'b0}}, st_len - st_cnt};
  assign gap_past_eop = (st_len != {CountW{1'b0}}) && (rob_rel_addr >= cells_left);

  always @* begin
    new_mode   = st_mode;
    new_epoch  = st_epoch;
    push_epoch = rob_rel_epoch;
    new_len    = st_len;
    new_cnt    = st_cnt;
    new_head   = st_head;
    new_tail   = st_tail;
    push       = 1'b0;
    push_drop  = 1'b1;
    push_head  = rob_rel_addr;
    push_cells = OneCell;
    append     = 1'b0;
    prestep    = 1'b0;
    desc_drop  = {RSF_RSM_NDROP{1'b0}};
    mode_bad   = 1'b0;
    if (rob_rel_flush) begin
      new_mode = ModeIdle;
      if (st_mode == ModePacket) begin
        push                                            = 1'b1;
        push_head                                       = st_head;
        push_epoch                                      = st_epoch;
        push_cells                                      = st_cnt;
        desc_drop[RSF_DROP_RSM_RESYNC-RSF_DROP_RSM_GAP] = 1'b1;
      end
    end else if (rob_rel_null) begin
      if (st_mode == ModePacket) begin
        new_mode                                     = gap_past_eop ? ModeIdle : ModeDiscard;
        new_cnt                                      = st_cnt + rob_rel_addr[CountW-1:0];
        push                                         = 1'b1;
        push_head                                    = st_head;
        push_epoch                                   = st_epoch;
        push_cells                                   = st_cnt;
        desc_drop[RSF_DROP_RSM_GAP-RSF_DROP_RSM_GAP] = 1'b1;
      end else if (st_mode == ModeDiscard) begin
        new_cnt = st_cnt + rob_rel_addr[CountW-1:0];
        if (gap_past_eop) begin
          new_mode = ModeIdle;
        end
      end
    end else if (rob_rel_sop && st_mode == ModePacket) begin
      // The open packet is cut short. We drop it first and take the SOP
      // cell again in the next cycle, so one descriptor never pushes twice.
      prestep                                         = 1'b1;
      new_mode                                        = ModeIdle;
      push                                            = 1'b1;
      push_head                                       = st_head;
      push_epoch                                      = st_epoch;
      push_cells                                      = st_cnt;
      desc_drop[RSF_DROP_RSM_LENGTH-RSF_DROP_RSM_GAP] = 1'b1;
    end else if (rob_rel_sop) begin
      new_mode = ModeIdle;
      if (rob_rel_eop) begin
        push      = 1'b1;
        push_drop = 1'b0;
      end else if (rob_rel_size > MaxCells) begin
        new_mode                                          = ModeDiscard;
        new_len                                           = {CountW{1'b0}};
        push                                              = 1'b1;
        desc_drop[RSF_DROP_RSM_TOO_LONG-RSF_DROP_RSM_GAP] = 1'b1;
      end else if (rob_rel_size < MinMultiCells) begin
        new_mode                                        = ModeDiscard;
        new_len                                         = {CountW{1'b0}};
        push                                            = 1'b1;
        desc_drop[RSF_DROP_RSM_LENGTH-RSF_DROP_RSM_GAP] = 1'b1;
      end else begin
        new_mode  = ModePacket;
        new_epoch = rob_rel_epoch;
        new_len   = rob_rel_size;
        new_cnt   = OneCell;
        new_head  = rob_rel_addr;
        new_tail  = rob_rel_addr;
      end
    end else begin
      case (st_mode)
        ModePacket: begin
          append     = 1'b1;
          push_head  = st_head;
          push_epoch = st_epoch;
          push_cells = cnt_next;
          if (rob_rel_eop) begin
            new_mode = ModeIdle;
            push     = 1'b1;
            if (cnt_next == st_len) begin
              push_drop = 1'b0;
            end else begin
              desc_drop[RSF_DROP_RSM_LENGTH-RSF_DROP_RSM_GAP] = 1'b1;
            end
          end else if (cnt_next == st_len) begin
            new_mode                                        = ModeDiscard;
            new_len                                         = {CountW{1'b0}};
            push                                            = 1'b1;
            desc_drop[RSF_DROP_RSM_LENGTH-RSF_DROP_RSM_GAP] = 1'b1;
          end else begin
            new_cnt  = cnt_next;
            new_tail = rob_rel_addr;
          end
        end
        ModeDiscard: begin
          push    = 1'b1;
          new_cnt = cnt_next;
          if (rob_rel_eop) begin
            new_mode = ModeIdle;
          end
        end
        ModeIdle: begin
          push = 1'b1;
          new_mode = rob_rel_eop ? ModeIdle : ModeDiscard;
          new_len = {CountW{1'b0}};
          desc_drop[RSF_DROP_RSM_NO_SOP-RSF_DROP_RSM_GAP] = 1'b1;
        end
        default: begin
          mode_bad = 1'b1;
          push     = 1'b1;
          new_mode = ModeDiscard;
          new_len  = {CountW{1'b0}};
        end
      endcase
    end
  end

  // The output engine owns the link RAM in the cycles it reads it
  assign act           = rob_rel_valid & ~pkt_full & ~link_rd;
  assign rsm_rel_ready = act & ~prestep;

  genvar w;
  generate
    for (w = 0; w < RSF_NUM_WIN; w = w + 1) begin : g_win
      rsf_preg #(
          .WIDTH(WinStateW)
      ) u_state (
          .clk  (clk),
          .rst_n(rst_n),
          .lat  (sm_latent),
          .en   (act & (rob_rel_win == w)),
          .d    ({new_mode, new_epoch, new_len, new_cnt, new_head, new_tail}),
          .q    (win_state_bus[w*WinStateW+:WinStateW]),
          .err  (win_err[w])
      );
    end
  endgenerate

  // Packet queue
  assign pkt_wdata = {push_drop, push_epoch, rob_rel_win, push_head, push_cells, rob_rel_size};

  rsf_fifo #(
      .WIDTH(EntryW),
      .DEPTH(PktDepth),
      .CNT_W(PktCntW)
  ) u_pkt (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .push (act & push),
      .wdata(pkt_wdata),
      .pop  (pkt_pop),
      .rdata(pkt_rdata),
      .full (pkt_full),
      .empty(pkt_empty),
      .count(pkt_count),
      .err  (pkt_err)
  );

  assign {entry_drop, entry_epoch, entry_win, entry_head, entry_cells, entry_size} = pkt_rdata;

  // Link RAM, next cell address of each chained cell
  assign link_we = act & append;
  assign link_en = link_we | link_rd;
  assign link_addr = link_rd ? cur_addr : st_tail;
  assign link_wdata = {{(LinkDataW - RSF_ROB_AW) {1'b0}}, rob_rel_addr};

  rsf_secded_enc u_link_enc (
      .data ({{(SecdedW - LinkDataW) {1'b0}}, link_wdata}),
      .lat  (sm_latent),
      .check(link_wcheck)
  );

  rsf_ram_sp #(
      .DEPTH (RSF_ROB_CELLS),
      .WIDTH (SecdedW),
      .ADDR_W(RSF_ROB_AW)
  ) u_link_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (link_en),
      .we   (link_we),
      .addr (link_addr),
      .wdata({link_wcheck, link_wdata}),
      .rdata(link_rdata)
  );

  rsf_secded_dec u_link_dec (
      .data      ({{(SecdedW - LinkDataW) {1'b0}}, link_rdata[LinkDataW-1:0]}),
      .check     (link_rdata[SecdedW-1:LinkDataW]),
      .data_out  (link_fixed),
      .err_single(link_single),
      .err_double(link_double)
  );

  assign link_bad = link_rd_q & (link_double | (|link_fixed[SecdedW-1:RSF_ROB_AW]));

  // Fetch engine
  assign {cur_epoch, cur_win, cur_addr, next_addr, cur_left, cur_size, cur_first, issued, next_ok,
          link_rd_q} = fetch_q;
  assign cur_last = cur_left == OneCell;
  assign link_rd = (fetch_send | fetch_drop) & ~cur_last & ~next_ok & ~link_rd_q;
  assign rsm_rd_valid = fetch_send & ~issued & slot_free;
  assign rsm_rd_addr = cur_addr;
  assign rd_take = rsm_rd_valid & rob_rd_ready;
  assign drop_free = fetch_drop & (cur_last | next_ok);
  assign issued_now = issued | rd_take;

  always @* begin
    fetch_state_d = fetch_state_q;
    fetch_d       = fetch_q;
    fetch_send    = 1'b0;
    fetch_drop    = 1'b0;
    fetch_start   = 1'b0;
    fetch_fsm_err = 1'b0;
    next_addr_d   = next_addr;
    next_ok_d     = next_ok;
    issued_d      = issued;
    cur_first_d   = cur_first;
    case (fetch_state_q)
      RSF_FSM_S0: begin
        // A drop waits for the slots to drain, so frees stay in order
        if (!pkt_empty && (!entry_drop || (slots_used == 2'd0 && !abort_q))) begin
          fetch_start = 1'b1;
          fetch_state_d = entry_drop ? RSF_FSM_S2 : RSF_FSM_S1;
          fetch_d = {
            entry_epoch,
            entry_win,
            entry_head,
            {RSF_ROB_AW{1'b0}},
            entry_cells,
            entry_size,
            1'b1,
            1'b0,
            1'b0,
            1'b0
          };
        end
      end
      RSF_FSM_S1: begin
        fetch_send = 1'b1;
      end
      RSF_FSM_S2: begin
        fetch_drop = 1'b1;
      end
      default: begin
        fetch_fsm_err = 1'b1;
      end
    endcase

    if (fetch_send || fetch_drop) begin
      next_addr_d = next_addr;
      next_ok_d   = next_ok;
      issued_d    = issued_now;
      cur_first_d = cur_first & ~rd_take;
      if (link_rd_q) begin
        next_addr_d = link_fixed[RSF_ROB_AW-1:0];
        next_ok_d   = 1'b1;
      end
      if ((fetch_send && rd_take && cur_last) || (drop_free && cur_last)) begin
        fetch_state_d = RSF_FSM_S0;
      end
      if ((fetch_send && issued_now && next_ok) || (drop_free && next_ok)) begin
        fetch_d = {cur_epoch, cur_win, next_addr, next_addr, cur_left - 1'b1, cur_size, 4'b0000};
      end else begin
        fetch_d = {
          cur_epoch,
          cur_win,
          cur_addr,
          next_addr_d,
          cur_left,
          cur_size,
          cur_first_d,
          issued_d,
          next_ok_d,
          link_rd
        };
      end
    end

    // A broken chain cannot be followed, so the engine stops in its error state
    if (link_bad) begin
      fetch_state_d = RSF_FSM_S3;
    end
  end

  assign pkt_pop = fetch_start;

  rsf_preg #(
      .WIDTH      (RSF_FSM_W),
      .RESET_VALUE(RSF_FSM_S0)
  ) u_fetch_state (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (fetch_state_d),
      .q    (fetch_state_q),
      .err  (ctl_err[0])
  );

  rsf_preg #(
      .WIDTH(FetchW)
  ) u_fetch (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (fetch_d),
      .q    (fetch_q),
      .err  (ctl_err[1])
  );

  // Output slots, {wp, fp, rp, used, abort} and the beat index
  assign {slot_wp, slot_fp, slot_rp, slots_used} = slot_ptr_q[5:1];
  assign abort_q = slot_ptr_q[0];
  assign slot_free = slots_used != SlotsFull;

  assign head_info = slot_info_q[slot_rp*SlotInfoW+:SlotInfoW];
  assign {head_epoch, head_win, head_addr, head_first, head_last, head_size} = head_info;
  assign head_ready = (slots_used != 2'd0) & slot_filled_q[slot_rp];
  assign head_uncorr = slot_uncorr_q[slot_rp];

  // Bytes of the cell, beats and keep
  assign head_bytes = (head_last && head_size != {RSF_SIZE_W{1'b0}}) ?
                      {1'b0, head_size} : FullCellBytes;
  assign head_bytes_m1 = head_bytes - 1'b1;
  assign last_beat = head_bytes_m1[BytesW-2:BytesW-1-BeatIdxW];
  assign beat_base = {1'b0, beat, 4'b0000};
  assign beat_bytes = head_bytes - beat_base;
  assign keep_full = ({{KeepW{1'b0}}, 1'b1} << beat_bytes[4:0]) - 1'b1;

  assign discard_cell = head_ready & (abort_q | (head_uncorr & head_first));
  assign send_null = head_ready & ~abort_q & head_uncorr & ~head_first;
  assign send_beats = head_ready & ~abort_q & ~head_uncorr;
  // A packet beat goes out in any cycle the scheduled path leaves free
  assign out_enable = csr_enable & ~sm_kill & ~fetch_fsm_err;
  assign out_ready = out_enable & (~out_valid_q | m_axis_tready);
  assign beat_last = beat == last_beat;
  assign beat_take = out_ready & ~sched_beat_valid & (send_beats | send_null);
  assign cell_done = discard_cell | (beat_take & (send_null | beat_last));

  assign credit_keep = send_null ? {KeepW{1'b0}} :
                       (head_last && beat_last) ? keep_full[KeepW-1:0] : {KeepW{1'b1}};
  assign credit_last = send_null | (head_last & beat_last);

  // output register
  // A beat the host has not taken stays, and a kill empties it at once.
  assign out_load = sched_beat_valid | beat_take;
  assign out_valid_d = (out_load | (out_valid_q & ~m_axis_tready)) & ~sm_kill;

  rsf_preg #(
      .WIDTH(1)
  ) u_out_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (out_valid_d),
      .q    (out_valid_q),
      .err  (out_err[0])
  );

  rsf_preg #(
      .WIDTH(KeepW + 1 + RSF_EP_W + RSF_CLASS_W + 3)
  ) u_out_ctl (
      .clk(clk),
      .rst_n(rst_n),
      .lat(sm_latent),
      .en(out_load),
      .d    (sched_beat_valid ?
          {sched_beat_keep, sched_beat_last, sched_beat_id, sched_beat_dest, sched_beat_user} :
          {credit_keep, credit_last, head_win, send_null, head_win[RSF_CLASS_W-1:0]}),
      .q({out_keep_q, out_last_q, out_id_q, out_dest_q, out_user_q}),
      .err(out_err[1])
  );

  always @(posedge clk) begin
    if (out_load) begin
      out_data_q <= sched_beat_valid ? sched_beat_data :
                    send_null ? {BeatW{1'b0}} : slot_data_q[slot_rp][beat*BeatW+:BeatW];
    end
  end

  assign m_axis_tvalid = out_valid_q;
  assign m_axis_tdata = out_data_q;
  assign m_axis_tkeep = out_keep_q;
  assign m_axis_tlast = out_last_q;
  assign m_axis_tid = out_id_q;
  assign m_axis_tdest = out_dest_q;
  assign m_axis_tuser = out_user_q;

  // scheduled cells
  rsf_rsm_sched u_sched (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_sched_timeout(csr_sched_timeout),
      .cal_time         (cal_time),
      .rob_sched_valid  (rob_sched_valid),
      .rob_sched_src    (rob_sched_src),
      .rob_sched_class  (rob_sched_class),
      .rob_sched_seq    (rob_sched_seq),
      .rob_sched_sop    (rob_sched_sop),
      .rob_sched_eop    (rob_sched_eop),
      .rob_sched_size   (rob_sched_size),
      .rob_sched_uncorr (rob_sched_uncorr),
      .rob_sched_data   (rob_sched_data),
      .out_ready        (out_ready),
      .beat_valid       (sched_beat_valid),
      .beat_data        (sched_beat_data),
      .beat_keep        (sched_beat_keep),
      .beat_last        (sched_beat_last),
      .beat_id          (sched_beat_id),
      .beat_dest        (sched_beat_dest),
      .beat_user        (sched_beat_user),
      .evt_gap          (sched_gap),
      .evt_no_sop       (sched_no_sop),
      .evt_length       (sched_length),
      .evt_uncorr       (sched_uncorr),
      .evt_bp           (sched_bp),
      .evt_pkt_out      (sched_pkt_out),
      .chk_parity       (sched_chk_parity),
      .chk_tvec         (sched_chk_tvec),
      .sm_latent        (sm_latent),
      .sm_tv_req        (sm_tv_req)
  );

  always @* begin
    slot_info_d   = slot_info_q;
    slot_filled_d = slot_filled_q;
    slot_ptr_d    = slot_ptr_q;
    if (rd_take) begin
      slot_info_d[slot_wp*SlotInfoW+:SlotInfoW] = {
        cur_epoch, cur_win, cur_addr, cur_first, cur_last, cur_size
      };
      slot_filled_d[slot_wp] = 1'b0;
      slot_ptr_d[5] = ~slot_wp;
    end
    if (rob_rd_valid) begin
      slot_filled_d[slot_fp] = 1'b1;
      slot_ptr_d[4] = ~slot_fp;
    end
    if (cell_done) begin
      slot_ptr_d[3] = ~slot_rp;
      if (head_last) begin
        slot_ptr_d[0] = 1'b0;
      end else if (head_uncorr) begin
        slot_ptr_d[0] = 1'b1;
      end
    end
    slot_ptr_d[2:1] = slots_used + {1'b0, rd_take} - {1'b0, cell_done};

    beat_d = beat;
    if (cell_done) begin
      beat_d = {BeatIdxW{1'b0}};
    end else if (beat_take) begin
      beat_d = beat + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rob_rd_valid) begin
      slot_data_q[slot_fp]   <= rob_rd_data;
      slot_uncorr_q[slot_fp] <= rob_rd_uncorr;
    end
  end

  rsf_preg #(
      .WIDTH(NumSlots * SlotInfoW)
  ) u_slot_info (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (slot_info_d),
      .q    (slot_info_q),
      .err  (ctl_err[2])
  );

  rsf_preg #(
      .WIDTH(NumSlots + 6)
  ) u_slot_ptr (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({slot_filled_d, slot_ptr_d}),
      .q    ({slot_filled_q, slot_ptr_q}),
      .err  (ctl_err[3])
  );

  rsf_preg #(
      .WIDTH(BeatIdxW)
  ) u_beat (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (beat_d),
      .q    (beat),
      .err  (ctl_err[4])
  );

  // Frees, from the slots or from a dropped packet walk
  assign rsm_free_valid = cell_done | drop_free;
  assign rsm_free_addr  = drop_free ? cur_addr : head_addr;
  assign rsm_free_win   = drop_free ? cur_win : head_win;
  assign rsm_free_epoch = drop_free ? cur_epoch : head_epoch;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bits = ^{
    pkt_count,
    beat_bytes[BytesW-1:5],
    keep_full[KeepW],
    head_bytes_m1[BytesW-1],
    head_bytes_m1[BytesW-1-BeatIdxW-1:0]
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // Drops, events and checkers
  // A scheduled and a credit drop of one reason in the same cycle count once.
  assign sched_drop = {sched_bp, 1'b0, sched_uncorr, 1'b0, sched_length, sched_no_sop, sched_gap};
  assign rsm_drop_evt = (desc_drop & {RSF_RSM_NDROP{act}}) | sched_drop |
      ({{(RSF_RSM_NDROP - 1) {1'b0}}, (discard_cell & ~abort_q) | (beat_take & send_null)}
       << (RSF_DROP_RSM_UNCORR - RSF_DROP_RSM_GAP));
  assign rsm_pkt_out_evt = (beat_take & send_beats & head_last & beat_last) | sched_pkt_out;

  assign rsm_chk[RSF_CHK_PARITY] = (|win_err) | (|ctl_err) | pkt_err | link_bad | (act & mode_bad) |
                                   (|out_err) | sched_chk_parity;
  assign rsm_chk[RSF_CHK_FSM] = fetch_fsm_err;
  assign rsm_chk[RSF_CHK_TVEC] = sched_chk_tvec;
  assign rsm_chk[RSF_CHK_RELCMP] = 1'b0;
  assign rsm_chk[RSF_CHK_ECC1] = link_rd_q & link_single & ~link_bad;
  assign rsm_chk[RSF_CHK_ECC2] = link_bad;
  assign rsm_chk[RSF_CHK_CRC] = 1'b0;

endmodule
