// Bound checker for rsf_rsm: reads, check pass, frees, output handshake and packet order
module rsf_rsm_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         rsm_rd_valid,
    input logic [  8:0] rsm_rd_addr,
    input logic         rob_rd_ready,
    input logic         rob_rd_valid,
    input logic         rob_rel_valid,
    input logic         rsm_rel_ready,
    input logic         rsm_free_valid,
    input logic         cell_done,
    input logic         drop_free,
    input logic [  1:0] slots_used,
    input logic [  1:0] slot_filled_q,
    input logic         slot_fp,
    input logic         slot_fill,
    input logic         tag_empty,
    input logic         check_pop,
    input logic         check_take,
    input logic         ready_take,
    input logic         ready_bad,
    input logic         ready_drop,
    input logic [  5:0] ready_cells,
    input logic         beat_take,
    input logic         credit_last,
    input logic [  5:0] head_win,
    input logic         sched_beat_valid,
    input logic         sched_first,
    input logic [  5:0] sched_stream,
    input logic         sm_kill,
    input logic         m_axis_tvalid,
    input logic         m_axis_tready,
    input logic         m_axis_tlast,
    input logic [  3:0] m_axis_tid,
    input logic [  1:0] m_axis_tdest,
    input logic [  2:0] m_axis_tuser,
    input logic [ 15:0] m_axis_tkeep,
    input logic [127:0] m_axis_tdata
);

  logic       in_packet_q;
  logic [5:0] stream_q;
  logic [6:0] check_reads_q;

  a_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsm_rd_valid && !rob_rd_ready |=> rsm_rd_valid && $stable(
      rsm_rd_addr
  ))
  else $error("rsf_rsm read request dropped or changed while waiting");

  a_slots_range :
  assert property (@(posedge clk) disable iff (!rst_n) slots_used <= 2'd2)
  else $error("rsf_rsm more than two slots in use");

  // Every returning word was asked for, and a slot word lands in a reserved slot that is still empty
  a_rd_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rob_rd_valid |-> !tag_empty)
  else $error("rsf_rsm read data that nobody waits for");

  a_rd_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_fill |-> slots_used != 2'd0 && !slot_filled_q[slot_fp])
  else $error("rsf_rsm read data without a reserved slot");

  // Every cell of a packet of more than one cell is read by the check walk before the packet goes on
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) check_reads_q <= '0;
    else if (check_pop) check_reads_q <= '0;
    else if (check_take) check_reads_q <= check_reads_q + 7'd1;
  end

  a_checked_before_send :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready_take && !ready_drop && ready_cells != 6'd1 |-> check_reads_q == {1'b0, ready_cells})
  else $error("rsf_rsm packet handed on before every cell was checked");

  a_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rsm_rel_ready |-> rob_rel_valid)
  else $error("rsf_rsm ready without a descriptor");

  a_one_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(cell_done && drop_free))
  else $error("rsf_rsm two frees in one cycle");

  a_free_source :
  assert property (@(posedge clk) disable iff (!rst_n) rsm_free_valid == (cell_done || drop_free))
  else $error("rsf_rsm free without a cause");

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready && !sm_kill |=> sm_kill || m_axis_tvalid && $stable(
      {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tid, m_axis_tdest, m_axis_tuser}
  ))
  else
    $error(
        "rsf_rsm output beat changed or withdrawn before the host took it"
    );  // The first beat of a scheduled cell is on the port in the next cycle, T
  a_sched_first_at_t :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_first && !sm_kill |=> sm_kill || m_axis_tvalid && {m_axis_tid, m_axis_tdest} == $past(
      sched_stream
  ))
  else $error("rsf_rsm scheduled first beat missed its cycle");

  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(beat_take && sched_beat_valid))
  else $error("rsf_rsm packet and scheduled beat loaded together");

  // Packet beats of one credit packet come from one window, scheduled beats may cut in
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q <= 1'b0;
      stream_q    <= '0;
    end else if (beat_take) begin
      in_packet_q <= !credit_last;
      stream_q    <= head_win;
    end
  end

  a_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_take && in_packet_q |-> head_win == stream_q)
  else $error("rsf_rsm credit packet interleaved with another window");

endmodule

bind rsf_rsm rsf_rsm_sva u_rsm_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .rsm_rd_valid    (rsm_rd_valid),
    .rsm_rd_addr     (rsm_rd_addr),
    .rob_rd_ready    (rob_rd_ready),
    .rob_rd_valid    (rob_rd_valid),
    .rob_rel_valid   (rob_rel_valid),
    .rsm_rel_ready   (rsm_rel_ready),
    .rsm_free_valid  (rsm_free_valid),
    .cell_done       (cell_done),
    .drop_free       (drop_free),
    .slots_used      (u_out.slots_used),
    .slot_filled_q   (u_out.slot_filled_q),
    .slot_fp         (u_out.slot_fp),
    .slot_fill       (slot_fill),
    .tag_empty       (u_check.tag_empty),
    .check_pop       (pop),
    .check_take      (u_check.check_take),
    .ready_take      (ready_take),
    .ready_bad       (ready_bad),
    .ready_drop      (ready_drop),
    .ready_cells     (ready_cells),
    .beat_take       (u_out.beat_take),
    .credit_last     (u_out.credit_last),
    .head_win        (u_out.head_win),
    .sched_beat_valid(sched_beat_valid),
    .sched_first     (u_sched.stage_go),
    .sched_stream    (u_sched.stage_stream),
    .sm_kill         (sm_kill),
    .m_axis_tvalid   (m_axis_tvalid),
    .m_axis_tready   (m_axis_tready),
    .m_axis_tlast    (m_axis_tlast),
    .m_axis_tid      (m_axis_tid),
    .m_axis_tdest    (m_axis_tdest),
    .m_axis_tuser    (m_axis_tuser),
    .m_axis_tkeep    (m_axis_tkeep),
    .m_axis_tdata    (m_axis_tdata)
);
