// Output slots and the host egress register.
// Two slots hold the cells of the credit packet being delivered, each reserved
// when its read is issued and filled when the data comes back. The head slot
// is cut into beats for m_axis_tdata, and scheduled beats from rsf_rsm_sched
// take the register in the cycles they need. A cell that arrives with an
// uncorrectable error although its packet passed the check ends the packet
// with an abort beat.
module rsf_rsm_out (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         csr_enable,
    input  wire         slot_take,
    input  wire [  2:0] take_epoch,
    input  wire [  5:0] take_win,
    input  wire [  8:0] take_addr,
    input  wire         take_first,
    input  wire         take_last,
    input  wire [  5:0] take_size,
    input  wire         slot_fill,
    input  wire [511:0] rob_rd_data,
    input  wire         rob_rd_uncorr,
    output wire         slot_free,
    output wire         out_idle,
    output wire         out_ready,
    input  wire         sched_beat_valid,
    input  wire [127:0] sched_beat_data,
    input  wire [ 15:0] sched_beat_keep,
    input  wire         sched_beat_last,
    input  wire [  3:0] sched_beat_id,
    input  wire [  1:0] sched_beat_dest,
    input  wire [  2:0] sched_beat_user,
    output wire         cell_done,
    output wire [  8:0] done_addr,
    output wire [  5:0] done_win,
    output wire [  2:0] done_epoch,
    output wire         drop_uncorr,
    output wire         pkt_out,
    output wire [127:0] m_axis_tdata,
    output wire [ 15:0] m_axis_tkeep,
    output wire         m_axis_tlast,
    output wire [  3:0] m_axis_tid,
    output wire [  1:0] m_axis_tdest,
    output wire [  2:0] m_axis_tuser,
    output wire         m_axis_tvalid,
    input  wire         m_axis_tready,
    output wire         chk_parity,
    input  wire         fetch_fsm_err,
    input  wire         sm_kill,
    input  wire         sm_latent
);

  // Shared constants, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NumSlots = 2;
  localparam integer SlotInfoW = RSF_EPOCH_W + RSF_WIN_W + RSF_ROB_AW + 2 + RSF_SIZE_W;
  localparam integer BeatIdxW = 2;
  localparam integer BeatW = RSF_AXIS_W;
  localparam integer KeepW = RSF_AXIS_KEEP_W;
  localparam integer BytesW = RSF_SIZE_W + 1;
  localparam [BytesW-1:0] FullCellBytes = RSF_CELL_BYTES[BytesW-1:0];
  localparam [1:0] SlotsFull = NumSlots[1:0];

  // Slots
  wire [NumSlots*SlotInfoW-1:0] slot_info_q;
  reg  [NumSlots*SlotInfoW-1:0] slot_info_d;
  reg  [     RSF_CELL_BITS-1:0] slot_data_q   [0:NumSlots-1];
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
  reg  [          BeatIdxW-1:0] beat_d;
  wire                          abort_q;
  wire [         SlotInfoW-1:0] head_info;
  wire [       RSF_EPOCH_W-1:0] head_epoch;
  wire [         RSF_WIN_W-1:0] head_win;
  wire [        RSF_ROB_AW-1:0] head_addr;
  wire                          head_first;
  wire                          head_last;
  wire [        RSF_SIZE_W-1:0] head_size;
  wire                          head_ready;
  wire                          head_uncorr;
  wire [                   2:0] ctl_err;

  // Beats
  wire [            BytesW-1:0] head_bytes;
  wire [            BytesW-1:0] head_bytes_m1;
  wire [          BeatIdxW-1:0] last_beat;
  wire [            BytesW-1:0] beat_base;
  wire [            BytesW-1:0] beat_bytes;
  wire [               KeepW:0] keep_full;
  wire                          send_beats;
  wire                          send_null;
  wire                          discard_cell;
  wire                          beat_take;
  wire                          beat_last;
  wire                          out_enable;
  wire [             KeepW-1:0] credit_keep;
  wire                          credit_last;

  // Output register
  wire                          out_load;
  wire                          out_valid_q;
  wire                          out_valid_d;
  wire [             KeepW-1:0] out_keep_q;
  wire                          out_last_q;
  wire [          RSF_EP_W-1:0] out_id_q;
  wire [       RSF_CLASS_W-1:0] out_dest_q;
  wire [                   2:0] out_user_q;
  reg  [             BeatW-1:0] out_data_q;
  wire [                   1:0] out_err;

  // Output slots, {wp, fp, rp, used, abort} and the beat index
  assign {slot_wp, slot_fp, slot_rp, slots_used} = slot_ptr_q[5:1];
  assign abort_q = slot_ptr_q[0];
  assign slot_free = slots_used != SlotsFull;

  assign out_idle = (slots_used == 2'd0) & ~abort_q;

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
  // A packet beat goes out in any cycle the scheduled path leaves free.
  // After a kill the slots keep draining with the port off, so rsf_rob can
  // still free its memory and answer syncs while the endpoint is silent.
  assign out_enable = csr_enable & ~sm_kill & ~fetch_fsm_err;
  assign out_ready = out_enable & (~out_valid_q | m_axis_tready);
  assign beat_last = beat == last_beat;
  assign beat_take = (out_ready | (sm_kill & ~fetch_fsm_err)) & ~sched_beat_valid &
      (send_beats | send_null);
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

  // The register only empties at the next edge, so the kill also masks it
  // in its first cycle, as it does s_axis_tready and pl_tx_valid
  assign m_axis_tvalid = out_valid_q & ~sm_kill;
  assign m_axis_tdata = out_data_q;
  assign m_axis_tkeep = out_keep_q;
  assign m_axis_tlast = out_last_q;
  assign m_axis_tid = out_id_q;
  assign m_axis_tdest = out_dest_q;
  assign m_axis_tuser = out_user_q;

  always @* begin
    slot_info_d   = slot_info_q;
    slot_filled_d = slot_filled_q;
    slot_ptr_d    = slot_ptr_q;
    if (slot_take) begin
      slot_info_d[slot_wp*SlotInfoW+:SlotInfoW] = {
        take_epoch, take_win, take_addr, take_first, take_last, take_size
      };
      slot_filled_d[slot_wp] = 1'b0;
      slot_ptr_d[5] = ~slot_wp;
    end
    if (slot_fill) begin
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
    slot_ptr_d[2:1] = slots_used + {1'b0, slot_take} - {1'b0, cell_done};

    beat_d = beat;
    if (cell_done) begin
      beat_d = {BeatIdxW{1'b0}};
    end else if (beat_take) begin
      beat_d = beat + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (slot_fill) begin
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
      .err  (ctl_err[0])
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
      .err  (ctl_err[1])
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
      .err  (ctl_err[2])
  );

  // Frees of delivered and discarded cells
  assign done_addr = head_addr;
  assign done_win = head_win;
  assign done_epoch = head_epoch;

  assign drop_uncorr = (discard_cell & ~abort_q) | (beat_take & send_null);
  assign pkt_out = beat_take & ~sm_kill & send_beats & head_last & beat_last;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bits = ^{
    beat_bytes[BytesW-1:5],
    keep_full[KeepW],
    head_bytes_m1[BytesW-1],
    head_bytes_m1[BytesW-1-BeatIdxW-1:0]
  };
  /* verilator lint_on UNUSEDSIGNAL */

  assign chk_parity = (|ctl_err) | (|out_err);

endmodule
