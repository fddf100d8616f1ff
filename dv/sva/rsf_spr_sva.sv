// Plane link checks, bound into rsf_spr
module rsf_spr_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         csr_enable,
    input logic [  3:0] csr_plane_mask,
    input logic [ 47:0] cal_time,
    input logic [  4:0] cal_phase,
    input logic [  9:0] cal_slot,
    input logic         cal_realign,
    input logic         cal_locked,
    input logic [ 31:0] cal_entry,
    input logic         sm_kill,
    input logic         ing_cell_valid,
    input logic [  1:0] ing_cell_tag,
    input logic         ing_cell_uncorr,
    input logic         spr_pop_valid,
    input logic [  5:0] spr_pop_voq,
    input logic         spr_go_valid,
    input logic [  5:0] spr_go_voq,
    input logic         crd_go_done,
    input logic         crd_go_ok,
    input logic [ 11:0] crd_go_seq,
    input logic [  5:0] crd_go_len,
    input logic         crd_ctl_valid,
    input logic [  3:0] crd_ctl_peer,
    input logic [  3:0] crd_ctl_plane_mask,
    input logic         spr_ctl_ready,
    input logic         spr_rx_valid,
    input logic         rob_rx_ready,
    input logic [  1:0] spr_rx_plane,
    input logic [ 63:0] spr_rx_hdr,
    input logic [511:0] spr_rx_data,
    input logic         spr_ctl_rx_valid,
    input logic         spr_stamp_valid,
    input logic [  3:0] spr_stamp_src,
    input logic [ 23:0] spr_stamp_ts,
    input logic         spr_stamp_close,
    input logic [ 23:0] send_time_q,
    input logic [127:0] pl_tx_data,
    input logic [  3:0] pl_tx_valid,
    input logic [  3:0] pl_rx_credit,
    input logic [  3:0] spr_plane_up,
    input logic [  3:0] spr_plane_active,
    input logic [  3:0] spr_plane_rx_mask,
    input logic [  4:0] spr_drop_evt,
    input logic         ld_valid,
    input logic [  1:0] ld_kind,
    input logic         ld_close,
    input logic         ld_kept,
    input logic [  1:0] ld_plane,
    input logic [  5:0] ld_voq,
    input logic [ 11:0] ld_seq,
    input logic         load_any,
    input logic [  3:0] load,
    input logic [511:0] load_payload,
    input logic [  3:0] tx_credit_avail,
    input logic [ 63:0] peer_rx_mask,
    input logic         crd_peer_upd_valid,
    input logic [  3:0] crd_peer_upd_peer,
    input logic         crd_peer_upd_echoed,
    input logic [  3:0] crd_peer_upd_open,
    input logic [  3:0] head_grant,
    input logic [  3:0] head_valid
);

  localparam logic [1:0] KindCredit = 2'd0;
  localparam logic [1:0] KindSched = 2'd1;
  localparam logic [1:0] KindCtrl = 2'd2;
  localparam logic [1:0] KindKeepalive = 2'd3;
  localparam int GoLat = 4;
  localparam int PopLat = 3;
  localparam int PrepToLoad = 5;
  localparam int CellBeats = 18;
  localparam int SlotToLoad = 3;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Plane state and calendar as judged in the preparation cycle, five
  // cycles before the load
  logic [PrepToLoad-1:0][ 3:0] active_history;
  logic [PrepToLoad-1:0][63:0] mask_history;
  logic [PrepToLoad-1:0][31:0] entry_history;
  logic [PrepToLoad-1:0]       locked_history;
  logic [PrepToLoad-1:0][63:0] open_history;

  // Planes open to credit cells per peer, set by an update whose echo
  // matched and closed when the plane leaves the active mask
  logic [63:0] open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      for (int peer = 0; peer < 16; peer++) begin
        logic [3:0] planes;
        planes = open_q[4*peer+:4];
        if (crd_peer_upd_valid && crd_peer_upd_echoed && crd_peer_upd_peer == 4'(peer))
          planes = crd_peer_upd_open;
        open_q[4*peer+:4] <= planes & spr_plane_active;
      end
    end
  end

  always_ff @(posedge clk) begin
    open_history   <= {open_history[PrepToLoad-2:0], open_q};
    active_history <= {active_history[PrepToLoad-2:0], spr_plane_active};
    mask_history   <= {mask_history[PrepToLoad-2:0], peer_rx_mask};
    entry_history  <= {entry_history[PrepToLoad-2:0], cal_entry};
    locked_history <= {locked_history[PrepToLoad-2:0], cal_locked};
  end

  // Reference of the granted credit packets, in go order
  typedef struct packed {
    logic [5:0]  voq;
    logic [11:0] seq;
    logic [5:0]  len;
  } grant_t;

  grant_t       granted_q        [$];
  logic         go_outstanding_q;
  logic   [5:0] go_voq_q;
  logic   [5:0] sent_q;
  logic         ld_credit;
  logic         ld_fresh;
  logic         ld_sched;
  logic   [1:0] granted_count;
  grant_t       granted_head;

  always_comb begin
    granted_count = 2'(granted_q.size() > 3 ? 3 : granted_q.size());
    granted_head  = (granted_q.size() != 0) ? granted_q[0] : '0;
  end

  assign ld_credit = ld_valid && ld_kind == KindCredit;
  assign ld_fresh  = ld_credit && !ld_kept;
  assign ld_sched  = ld_valid && ld_kind == KindSched;

  // A VOQ's first cell of one kind after a cell of the other kind waits for
  // the mode change hold, counted here per VOQ from that earlier cell
  localparam longint ModeHold = 4096 + 64;

  longint        cycle_q;
  longint        last_load_q  [64];
  logic   [63:0] last_seen_q;
  logic   [63:0] last_sched_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q      <= 0;
      last_seen_q  <= '0;
      last_sched_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1;
      if (ld_credit || ld_sched) begin
        last_load_q[ld_voq]  <= cycle_q;
        last_seen_q[ld_voq]  <= 1'b1;
        last_sched_q[ld_voq] <= ld_sched;
      end
    end
  end

  a_mode_hold :
  assert property ((ld_credit || ld_sched) && last_seen_q[ld_voq] &&
                   last_sched_q[ld_voq] != ld_sched |->
                   cycle_q - last_load_q[ld_voq] >= ModeHold);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q.delete();
      go_outstanding_q <= 1'b0;
      go_voq_q         <= '0;
      sent_q           <= '0;
    end else if (!csr_enable) begin
      granted_q.delete();
      go_outstanding_q <= 1'b0;
      sent_q           <= '0;
    end else begin
      if (spr_go_valid) begin
        go_outstanding_q <= 1'b1;
        go_voq_q         <= spr_go_voq;
      end else if (crd_go_done) begin
        go_outstanding_q <= 1'b0;
      end
      if (crd_go_done && crd_go_ok && go_outstanding_q && crd_go_len != 0) begin
        granted_q.push_back('{voq: go_voq_q, seq: crd_go_seq, len: crd_go_len});
      end
      if (ld_fresh && granted_q.size() != 0) begin
        if (sent_q + 1'b1 == granted_q[0].len) begin
          void'(granted_q.pop_front());
          sent_q <= '0;
        end else begin
          sent_q <= sent_q + 1'b1;
        end
      end
    end
  end

  // Packet go toward crd
  a_go_one_outstanding :
  assert property (spr_go_valid |-> !go_outstanding_q);

  a_go_answer :
  assert property (spr_go_valid |-> ##GoLat crd_go_done);

  a_go_done_expected :
  assert property (crd_go_done |-> go_outstanding_q || !csr_enable);

  a_go_at_most_two_granted :
  assert property (granted_count <= 2'd2);

  // Every credit cell belongs to a granted packet and takes the next number
  a_credit_cell_granted :
  assert property (ld_fresh && csr_enable |-> granted_count != 2'd0);

  a_credit_cell_numbered :
  assert property (ld_fresh && csr_enable && granted_count != 2'd0 |->
                   ld_voq == granted_head.voq && ld_seq == granted_head.seq + 12'(sent_q));

  // A good credit cell that reaches the load and is not loaded is kept. It
  // comes back with its number and payload before any newer credit cell.
  logic         kept_q;
  logic [  5:0] kept_voq_q;
  logic [ 11:0] kept_seq_q;
  logic [511:0] kept_payload_q;
  logic         credit_unloaded;

  assign credit_unloaded = ld_credit && csr_enable && !load_any &&
                           (ld_kept || (ing_cell_valid && !ing_cell_uncorr));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_q <= 1'b0;
    end else if (!csr_enable) begin
      kept_q <= 1'b0;
    end else if (credit_unloaded) begin
      kept_q     <= 1'b1;
      kept_voq_q <= ld_voq;
      kept_seq_q <= ld_seq;
      if (!ld_kept) kept_payload_q <= load_payload;
    end else if (ld_kept && load_any) begin
      kept_q <= 1'b0;
    end
  end

  a_kept_first :
  assert property (ld_fresh && csr_enable |-> !kept_q);

  a_kept_resent :
  assert property (ld_credit && ld_kept && csr_enable |->
                   kept_q && ld_voq == kept_voq_q && ld_seq == kept_seq_q &&
                   load_payload == kept_payload_q);

  // Pops toward ing
  a_pop_reaches_load :
  assert property (spr_pop_valid |-> ##PopLat ld_valid && ld_voq == $past(
      spr_pop_voq, PopLat
  ) && (ld_kind == KindCredit || ld_kind == KindSched));

  a_pop_spacing :
  assert property (spr_pop_valid |=> !(spr_pop_valid && spr_pop_voq == $past(
      spr_pop_voq, 1
  )) ##1 !(spr_pop_valid && spr_pop_voq == $past(
      spr_pop_voq, 2
  )) ##1 !(spr_pop_valid && spr_pop_voq == $past(
      spr_pop_voq, 3
  )));

  a_cell_returned :
  assert property ((ld_fresh || ld_sched) |-> ing_cell_valid && ing_cell_tag == ld_plane);

  // A good scheduled cell refused at its load is counted as a missed slot
  a_sched_refused_counted :
  assert property (ld_sched && csr_enable && ing_cell_valid && !ing_cell_uncorr && !load_any |=>
                   ##1 spr_drop_evt[4]);

  a_kept_no_pop :
  assert property (ld_kept |-> ld_credit && !ing_cell_valid);

  // Control cells from crd are held until taken or withdrawn.
  // The payload carries absolute fields and is rebuilt every cycle, so only
  // the request and its peer must hold.
  a_ctl_ready_valid :
  assert property (spr_ctl_ready |-> crd_ctl_valid);

  // A disable withdraws the request, and nothing is sent while disabled. crd
  // may also withdraw an offer whose plane mask has been empty for five
  // cycles, since no cell can be claimed for it by then.
  logic [2:0] ctl_unplaned_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctl_unplaned_q <= '0;
    else if (!crd_ctl_valid || crd_ctl_plane_mask != '0) ctl_unplaned_q <= '0;
    else if (ctl_unplaned_q != 3'd7) ctl_unplaned_q <= ctl_unplaned_q + 3'd1;
  end

  a_ctl_held :
  assert property (disable iff (!rst_n || !csr_enable)
      crd_ctl_valid && !spr_ctl_ready && !(crd_ctl_plane_mask == '0 && ctl_unplaned_q >= 3'd4)
      |=> crd_ctl_valid && $stable(crd_ctl_peer));

  // crd hears of a control cell only once it is loaded, and keeps it otherwise
  a_ctl_taken_loaded :
  assert property (spr_ctl_ready |-> load_any && ld_valid && ld_kind == KindCtrl && !ld_close);

  a_ctl_masks :
  assert property (spr_ctl_ready && load_any |->
                   load_payload[318:315] == spr_plane_rx_mask &&
                   load_payload[314:311] == spr_plane_active);

  // Cells and stamps toward rob
  a_rx_held :
  assert property (spr_rx_valid && !rob_rx_ready |=> spr_rx_valid && $stable(
      spr_rx_plane
  ) && $stable(
      spr_rx_hdr
  ) && $stable(
      spr_rx_data
  ));

  a_stamp_with_control :
  assert property (spr_stamp_valid == (spr_ctl_rx_valid || spr_stamp_close));

  a_close_to_rob_alone :
  assert property (spr_stamp_close |-> !spr_ctl_rx_valid);

  a_stamp_after_data :
  assert property (spr_stamp_valid |-> !spr_rx_valid);

  a_stamp_fields :
  assert property (spr_stamp_valid |-> spr_stamp_src == spr_rx_hdr[59:56] &&
                   spr_stamp_ts == spr_rx_hdr[39:16]);

  // Plane state
  a_active :
  assert property (spr_plane_active == (spr_plane_up & $past(csr_plane_mask)));

  a_rx_mask :
  assert property (spr_plane_rx_mask == spr_plane_active);

  a_rx_drop_single :
  assert property ($onehot0(spr_drop_evt[3:0]));

  a_kill :
  assert property (sm_kill |-> pl_tx_valid == 4'd0);

  a_no_credit_disabled :
  assert property (!csr_enable && $past(!csr_enable) |-> pl_rx_credit == 4'd0);

  a_head_pop :
  assert property ((head_grant & ~head_valid) == 4'd0);

  a_one_load :
  assert property ($onehot0(load));

  // Beats on the wire and the stamp of beat 0
  logic [3:0][4:0] beat_q;
  logic [3:0]      beat0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else begin
      for (int p = 0; p < 4; p++) begin
        if (!pl_tx_valid[p]) beat_q[p] <= '0;
        else beat_q[p] <= (beat_q[p] == 5'(CellBeats - 1)) ? 5'd0 : beat_q[p] + 1'b1;
      end
    end
  end

  for (genvar p = 0; p < 4; p++) begin : g_beat0
    assign beat0[p] = pl_tx_valid[p] && beat_q[p] == 5'd0;
  end

  a_one_start :
  assert property ($onehot0(beat0));

  for (genvar p = 0; p < 4; p++) begin : g_plane
    a_cell_start_phase :
    assert property (load[p] |-> cal_phase == 5'(4 * p + 3));

    a_cell_with_credit :
    assert property (load[p] |-> tx_credit_avail[p]);

    a_cell_length :
    assert property (load[p] |=> (pl_tx_valid[p] || sm_kill) [* CellBeats]);

    a_beat0_after_load :
    assert property (beat0[p] |-> $past(load[p]));

    // A plane starts a cell only once its last beat of the cell before is out
    a_no_overlap :
    assert property (load[p] |-> !pl_tx_valid[p] || beat_q[p] == 5'(CellBeats - 1));

    // Every cell is stamped in the cycle of its first header beat, so the
    // timebase may not jump between the load and that beat
    a_start_without_jump :
    assert property (beat0[p] |-> cal_time[23:0] == $past(cal_time[23:0]) + 24'd1);

    // Scheduled cells and keepalives carry the timebase, whose bits 23:16
    // are predicted a cycle early, which a timebase step defeats. Credit and
    // control cells carry the send time, which never steps.
    a_stamp_high :
    assert property (beat0[p] && pl_tx_data[32*p+20+:2] inside {KindSched, KindKeepalive} && cal_time[23:0] == $past(
        cal_time[23:0]
    ) + 24'd1 |-> pl_tx_data[32*p+:8] == cal_time[23:16]);

    a_stamp_low :
    assert property (beat0[p] && pl_tx_data[32*p+20+:2] inside {KindSched, KindKeepalive} ##1 pl_tx_valid[p] |->
                     pl_tx_data[32*p+16+:16] == $past(
        cal_time[15:0]
    ));

    a_send_stamp_high :
    assert property (beat0[p] && !(pl_tx_data[32*p+20+:2] inside {KindSched, KindKeepalive}) |->
                     pl_tx_data[32*p+:8] == send_time_q[23:16]);

    a_send_stamp_low :
    assert property (beat0[p] && !(pl_tx_data[32*p+20+:2] inside {KindSched, KindKeepalive}) ##1 pl_tx_valid[p] |->
                     pl_tx_data[32*p+16+:16] == $past(
        send_time_q[15:0]
    ));

    // A close cell only goes on a plane that was out of the active mask when
    // it was judged
    a_close_plane :
    assert property (load[p] && ld_close |-> !active_history[PrepToLoad-1][p]);

    // A credit cell goes only on a plane that was open toward its
    // destination when it was judged
    a_credit_on_open_plane :
    assert property (load[p] && ld_credit |-> open_history[PrepToLoad-1][4*ld_voq[5:2]+p]);

    a_data_on_shared_plane :
    assert property (load[p] && (ld_credit || ld_sched) |->
                     active_history[PrepToLoad-1][p] &&
                     mask_history[PrepToLoad-1][4*ld_voq[5:2]+p]);

    // A scheduled cell starts only in a slot of its plane on the grid it was
    // decided on, and the entry the calendar showed at that slot start names it
    a_sched_in_slot :
    assert property (ld_sched && ld_plane == 2'(p) |-> cal_phase == 5'(4 * p + 3) && !$past(
        cal_realign, SlotToLoad + 1
    ) && $past(
        cal_phase, SlotToLoad
    ) == 5'(4 * p) && $past(
        cal_slot, SlotToLoad
    ) == cal_slot && $past(
        cal_locked, SlotToLoad
    ) && $past(
        cal_entry[8*p+6], SlotToLoad
    ) && $past(
        cal_entry[8*p+:4], SlotToLoad
    ) == ld_voq[5:2] && $past(
        cal_entry[8*p+4+:2], SlotToLoad
    ) == ld_voq[1:0]);

    // A scheduled cell goes only in a slot whose calendar entry names it
    a_sched_own_slot :
    assert property (ld_sched && ld_plane == 2'(p) |->
                     locked_history[PrepToLoad-1] &&
                     entry_history[PrepToLoad-1][8*p+6] &&
                     entry_history[PrepToLoad-1][8*p+:4] == ld_voq[5:2] &&
                     entry_history[PrepToLoad-1][8*p+4+:2] == ld_voq[1:0]);
  end

endmodule

bind rsf_spr rsf_spr_sva u_spr_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .csr_enable       (csr_enable),
    .csr_plane_mask   (csr_plane_mask),
    .cal_time         (cal_time),
    .cal_phase        (cal_phase),
    .cal_slot         (cal_slot),
    .cal_realign      (cal_realign),
    .cal_locked       (cal_locked),
    .cal_entry        (cal_entry),
    .sm_kill          (sm_kill),
    .ing_cell_valid   (ing_cell_valid),
    .ing_cell_tag     (ing_cell_tag),
    .ing_cell_uncorr  (ing_cell_uncorr),
    .spr_pop_valid    (spr_pop_valid),
    .spr_pop_voq      (spr_pop_voq),
    .spr_go_valid     (spr_go_valid),
    .spr_go_voq       (spr_go_voq),
    .crd_go_done      (crd_go_done),
    .crd_go_ok        (crd_go_ok),
    .crd_go_seq       (crd_go_seq),
    .crd_go_len       (crd_go_len),
    .crd_ctl_valid    (crd_ctl_valid),
    .crd_ctl_peer     (crd_ctl_peer),
    .crd_ctl_plane_mask(crd_ctl_plane_mask),
    .spr_ctl_ready    (spr_ctl_ready),
    .spr_rx_valid     (spr_rx_valid),
    .rob_rx_ready     (rob_rx_ready),
    .spr_rx_plane     (spr_rx_plane),
    .spr_rx_hdr       (spr_rx_hdr),
    .spr_rx_data      (spr_rx_data),
    .spr_ctl_rx_valid (spr_ctl_rx_valid),
    .spr_stamp_valid  (spr_stamp_valid),
    .spr_stamp_src    (spr_stamp_src),
    .spr_stamp_ts     (spr_stamp_ts),
    .spr_stamp_close  (spr_stamp_close),
    .send_time_q      (send_time_q),
    .pl_tx_data       (pl_tx_data),
    .pl_tx_valid      (pl_tx_valid),
    .pl_rx_credit     (pl_rx_credit),
    .spr_plane_up     (spr_plane_up),
    .spr_plane_active (spr_plane_active),
    .spr_plane_rx_mask(spr_plane_rx_mask),
    .spr_drop_evt     (spr_drop_evt),
    .ld_valid         (ld_valid),
    .ld_kind          (ld_kind),
    .ld_close         (ld_close),
    .ld_kept          (ld_kept),
    .ld_plane         (ld_plane),
    .ld_voq           (ld_voq),
    .ld_seq           (ld_seq),
    .load_any         (load_any),
    .load             (load),
    .load_payload     (load_payload),
    .tx_credit_avail  (tx_credit_avail),
    .peer_rx_mask     (peer_rx_mask),
    .crd_peer_upd_valid(crd_peer_upd_valid),
    .crd_peer_upd_peer(crd_peer_upd_peer),
    .crd_peer_upd_echoed(crd_peer_upd_echoed),
    .crd_peer_upd_open(crd_peer_upd_open),
    .head_grant       (head_grant),
    .head_valid       (head_valid)
);
