// Bound checkers for rsf_rob: handshakes, scheduled timing and window invariants
module rsf_rob_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        csr_enable,
    input logic        spr_rx_valid,
    input logic [63:0] spr_rx_hdr,
    input logic        rob_rx_ready,
    input logic        rob_rel_valid,
    input logic [ 5:0] rob_rel_win,
    input logic [ 8:0] rob_rel_addr,
    input logic        rob_rel_null,
    input logic        rob_rel_flush,
    input logic [ 2:0] rob_rel_epoch,
    input logic        rsm_rel_ready,
    input logic        rsm_rd_valid,
    input logic [ 8:0] rsm_rd_addr,
    input logic        rob_rd_ready,
    input logic        rob_rd_valid,
    input logic        crd_sync_valid,
    input logic        rob_sync_ack_valid,
    input logic        rel_valid,
    input logic        rob_sched_valid,
    input logic        double_free,
    input logic        s3_arr,
    input logic [ 3:0] s3_arr_result,
    input logic        w_pending_q,
    input logic        rel_drop,
    input logic [ 5:0] arr_drop,
    input logic        flush_free,
    input logic        s3_valid,
    input logic        s3_release,
    input logic        s3_skip,
    input logic [ 5:0] s3_win,
    input logic [63:0] owed
);

  wire rd_take = rsm_rd_valid && rob_rd_ready;

  // Receive handshake, the sender holds its cell
  a_rx_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      spr_rx_valid && !rob_rx_ready |=> spr_rx_valid && $stable(
      spr_rx_hdr
  ))
  else $error("rsf_rob receive cell changed while waiting");

  a_rx_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !csr_enable |-> !rob_rx_ready)
  else $error("rsf_rob ready while disabled");

  // Release descriptors are held until taken
  a_rel_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_rel_valid && !rsm_rel_ready |=>
      rob_rel_valid && $stable(
      {rob_rel_win, rob_rel_addr, rob_rel_null, rob_rel_flush, rob_rel_epoch}
  ))
  else $error("rsf_rob release descriptor changed while waiting");

  // Read requests are held, and data returns exactly two cycles later
  a_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsm_rd_valid && !rob_rd_ready |=> rsm_rd_valid && $stable(
      rsm_rd_addr
  ))
  else $error("rsf_rob read request changed while waiting");

  a_rd_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rd_take |-> ##2 rob_rd_valid)
  else $error("rsf_rob read data missing");

  a_rd_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) rob_rd_valid |-> $past(rd_take, 2))
  else $error("rsf_rob read data without request");

  // A refused scheduled cell returns its address on the flush's free port,
  // and the flush holds its reads while a scheduled cell asks
  a_refuse_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(|arr_drop && flush_free))
  else $error("rsf_rob refused scheduled cell and flush free in the same cycle");

  // A scheduled release is presented exactly two cycles after rsf_rob_rel asks
  a_sched_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid |-> ##2 rob_sched_valid)
  else $error("rsf_rob scheduled cell not presented on time");

  a_sched_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) rob_sched_valid |-> $past(rel_valid, 2))
  else $error("rsf_rob scheduled cell without a release");

  a_sched_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(rel_valid && rel_drop))
  else $error("rsf_rob release and drop of a scheduled cell together");

  // Memory ownership
  a_no_double_free :
  assert property (@(posedge clk) disable iff (!rst_n) !double_free)
  else $error("rsf_rob address freed twice");

  // An arrival is issued only with a free address, so it is never retried
  a_no_retry :
  assert property (@(posedge clk) disable iff (!rst_n) s3_arr |-> (|s3_arr_result))
  else $error("rsf_rob arrival left the window pipeline without a result");

  a_one_result :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(s3_arr_result))
  else $error("rsf_rob arrival with two results");

  a_write_open :
  assert property (@(posedge clk) disable iff (!rst_n) w_pending_q |-> ##[1:3] !w_pending_q)
  else $error("rsf_rob cell write open for more than three cycles");

  // A window owed its flush descriptor neither releases nor skips, so the
  // descriptor stays ahead of the new epoch in the release queue
  a_owed_holds :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid && (s3_release || s3_skip) |-> !owed[s3_win])
  else $error("rsf_rob window %0d released or skipped while owed a flush descriptor", s3_win);

  // One sync outstanding, answered once
  a_ack_after_sync :
  assert property (@(posedge clk) disable iff (!rst_n) crd_sync_valid |-> ##[1:200] rob_sync_ack_valid)
  else $error("rsf_rob sync not acknowledged");

endmodule

// Window invariants at write-back
module rsf_rob_wpipe_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         s3_valid,
    input logic [169:0] s3_state_q
);

  localparam int Window = 64;

  logic [11:0] expected;
  logic [11:0] freed;
  logic [ 6:0] held;
  logic [63:0] row;
  logic [11:0] outstanding;

  assign expected    = s3_state_q[11:0];
  assign freed       = s3_state_q[23:12];
  assign held        = s3_state_q[33:27];
  assign row         = s3_state_q[169:106];
  assign outstanding = expected - freed;

  // freed <= expected <= freed + 64
  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> outstanding <= 12'(Window))
  else $error("rsf_rob expected runs %0d past freed", outstanding);

  a_held_count :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> 7'($countones(row)) == held)
  else $error("rsf_rob held count %0d with %0d present bits", held, $countones(row));

  // presence only in [expected, freed + 64)
  always @(posedge clk) begin
    if (rst_n && s3_valid) begin
      for (int d = 0; d < Window; d++) begin
        a_presence_range :
        assert (!(row[6'(expected[5:0]+d)] && (d >= Window - int'(outstanding))))
        else $error("rsf_rob present bit %0d past freed + 64", d);
      end
    end
  end

endmodule

bind rsf_rob rsf_rob_sva u_rob_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .csr_enable        (csr_enable),
    .spr_rx_valid      (spr_rx_valid),
    .spr_rx_hdr        (spr_rx_hdr),
    .rob_rx_ready      (rob_rx_ready),
    .rob_rel_valid     (rob_rel_valid),
    .rob_rel_win       (rob_rel_win),
    .rob_rel_addr      (rob_rel_addr),
    .rob_rel_null      (rob_rel_null),
    .rob_rel_flush     (rob_rel_flush),
    .rob_rel_epoch     (rob_rel_epoch),
    .rsm_rel_ready     (rsm_rel_ready),
    .rsm_rd_valid      (rsm_rd_valid),
    .rsm_rd_addr       (rsm_rd_addr),
    .rob_rd_ready      (rob_rd_ready),
    .rob_rd_valid      (rob_rd_valid),
    .crd_sync_valid    (crd_sync_valid),
    .rob_sync_ack_valid(rob_sync_ack_valid),
    .rel_valid         (rel_valid),
    .rob_sched_valid   (rob_sched_valid),
    .double_free       (double_free),
    .s3_arr            (s3_arr),
    .s3_arr_result     (s3_arr_result),
    .w_pending_q       (w_pending_q),
    .rel_drop          (rel_drop),
    .arr_drop          (arr_drop),
    .flush_free        (flush_free),
    .s3_valid          (s3_valid),
    .s3_release        (s3_release),
    .s3_skip           (s3_skip),
    .s3_win            (s3_win),
    .owed              (owed)
);

bind rsf_rob_wpipe rsf_rob_wpipe_sva u_wpipe_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .s3_valid  (s3_valid),
    .s3_state_q(s3_state_q)
);

// Stamp tables of the loss check: the restart gate per plane and stamp age
module rsf_rob_loss_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       peer_upd_valid,
    input logic [3:0] peer_upd_peer,
    input logic       peer_upd_restart,
    input logic       stamp_valid,
    input logic [3:0] stamp_src,
    input logic [1:0] stamp_plane,
    input logic       stamp_close,
    input logic       take_valid,
    input logic [3:0] take_src,
    input logic [1:0] take_plane,
    input logic       data_valid,
    input logic       queue_pop,
    input logic [3:0] table_write,
    input logic [3:0] write_src,
    input logic [1:0] write_plane,
    input logic       query_valid,
    input logic [3:0] query_src,
    input logic       check_valid_q,
    input logic [3:0] check_src_q,
    input logic [3:0] past
);

  localparam longint MaxAge = 64'd1 << 22;

  typedef struct packed {
    logic        open;
    logic [31:0] lives;
  } entry_t;

  // our own view of the gate, from the announcements and the control cells
  logic [3:0] shut_q[16];
  logic [3:0] shut_next[16];
  int unsigned lives_q[16];
  int unsigned lives_next[16];
  logic last_valid_q;
  logic last_close_q;
  logic [3:0] last_src_q;
  logic [1:0] last_plane_q;
  entry_t taken_q;
  entry_t queue_m[$];
  entry_t entry;
  longint cycle;
  longint written_at[16][4];
  logic [3:0] written_m[16];
  longint query_at[2][4];
  logic [3:0] query_known[2];

  always_comb begin
    for (int s = 0; s < 16; s++) begin
      shut_next[s]  = shut_q[s];
      lives_next[s] = lives_q[s];
    end
    if (peer_upd_valid && peer_upd_restart) begin
      shut_next[peer_upd_peer]  = 4'hF;
      lives_next[peer_upd_peer] = lives_q[peer_upd_peer] + 1;
    end
    if (peer_upd_valid && !peer_upd_restart && last_valid_q && !last_close_q && last_src_q == peer_upd_peer)
      shut_next[peer_upd_peer][last_plane_q] = 1'b0;
  end

  // gate and life of a stamp as it enters, after this cycle's updates
  function automatic entry_t arrival(logic [3:0] src, logic [1:0] plane);
    arrival.open  = !shut_next[src][plane];
    arrival.lives = lives_next[src];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < 16; s++) begin
        shut_q[s] <= '0;
        lives_q[s] <= 0;
        written_m[s] <= '0;
      end
      last_valid_q <= 1'b0;
      taken_q <= '0;
      queue_m.delete();
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      shut_q <= shut_next;
      lives_q <= lives_next;
      last_valid_q <= stamp_valid;
      last_close_q <= stamp_close;
      last_src_q <= stamp_src;
      last_plane_q <= stamp_plane;
      if (take_valid) taken_q <= arrival(take_src, take_plane);
      if (queue_pop && queue_m.size() != 0) entry = queue_m.pop_front();
      if (stamp_valid) queue_m.push_back(arrival(stamp_src, stamp_plane));
      if (|table_write) begin
        written_m[write_src][write_plane]  <= 1'b1;
        written_at[write_src][write_plane] <= cycle;
      end
      if (peer_upd_valid && peer_upd_restart) written_m[peer_upd_peer] <= '0;
      query_known[0] <= written_m[query_src];
      query_known[1] <= query_known[0];
      for (int p = 0; p < 4; p++) begin
        query_at[0][p] <= written_at[query_src][p];
        query_at[1][p] <= query_at[0][p];
      end
    end
  end

  // The stamp entered while its plane was open for the source, and no
  // announcement of the source has come since
  logic write_life_ok;

  always_comb begin
    if (data_valid) write_life_ok = taken_q.open && taken_q.lives == lives_next[write_src];
    else if (queue_m.size() != 0)
      write_life_ok = queue_m[0].open && queue_m[0].lives == lives_next[write_src];
    else write_life_ok = 1'b0;
  end

  a_no_stamp_while_shut :
  assert property (@(posedge clk) disable iff (!rst_n)
      |table_write |-> !shut_next[write_src][write_plane] && write_life_ok)
  else
    $error(
        "rsf_rob_loss stamp of source %0d written on plane %0d shut by its restart",
        write_src,
        write_plane
    );

  // A stamp that counts as after the question is known and at most 2^22
  // cycles old when the question is asked
  for (genvar p = 0; p < 4; p++) begin : g_age
    a_compared_known :
    assert property (@(posedge clk) disable iff (!rst_n)
        check_valid_q && past[p] |-> query_known[1][p] && cycle - query_at[1][p] <= MaxAge + 2)
    else
      $error(
          "rsf_rob_loss compared an unknown or aged stamp of source %0d on plane %0d",
          check_src_q,
          p
      );
  end

  wire unused_sva = ^{query_valid, entry};

endmodule

bind rsf_rob_loss rsf_rob_loss_sva u_loss_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .peer_upd_valid  (peer_upd_valid),
    .peer_upd_peer   (peer_upd_peer),
    .peer_upd_restart(peer_upd_restart),
    .stamp_valid     (stamp_valid),
    .stamp_src       (stamp_src),
    .stamp_plane     (stamp_plane),
    .stamp_close     (stamp_close),
    .take_valid      (take_valid),
    .take_src        (take_src),
    .take_plane      (take_plane),
    .data_valid      (data_valid),
    .queue_pop       (queue_pop),
    .table_write     (table_write),
    .write_src       (write_src),
    .write_plane     (write_plane),
    .query_valid     (query_valid),
    .query_src       (query_src),
    .check_valid_q   (check_valid_q),
    .check_src_q     (check_src_q),
    .past            (past)
);
