// Bound checker for rsf_ing: pop handshake, port sharing, VOQ updates, lists
module rsf_ing_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         s_axis_tready,
    input logic         csr_enable,
    input logic [ 11:0] csr_voq_cap,
    input logic [  4:0] csr_ep_count,
    input logic         sm_kill,
    input logic         spr_go_valid,
    input logic [  5:0] spr_go_voq,
    input logic         crd_go_done,
    input logic         crd_go_ok,
    input logic         spr_pop_valid,
    input logic [  5:0] spr_pop_voq,
    input logic [  1:0] spr_pop_tag,
    input logic         ing_voq_upd_valid,
    input logic [  5:0] ing_voq_upd_voq,
    input logic [ 11:0] ing_voq_upd_cells,
    input logic [  5:0] ing_voq_upd_head_len,
    input logic         ing_voq_upd_head_sched,
    input logic         ing_voq_upd_head_new,
    input logic [  5:0] ing_voq_upd_next_len,
    input logic [ 63:0] ing_voq_nonempty,
    input logic [ 63:0] ing_voq_sched,
    input logic         ing_cell_valid,
    input logic [  1:0] ing_cell_tag,
    input logic         ing_cell_sop,
    input logic         ing_cell_eop,
    input logic [  6:0] ing_chk,
    input logic         run,
    input logic         in_init,
    input logic         pop,
    input logic         flush_go,
    input logic [  5:0] flush_voq,
    input logic         ws_link,
    input logic         ws_append,
    input logic         ws_drop,
    input logic         ws_store,
    input logic         app_empty,
    input logic [  5:0] app_voq,
    input logic [  5:0] pkt_len,
    input logic         app_sched,
    input logic         alloc_issue,
    input logic [ 11:0] free_count_q,
    input logic [  1:0] spare_count_q,
    input logic         alloc_busy_q,
    input logic [  5:0] chain_len_q,
    input logic         link_double,
    input logic [  8:0] flush_owed_sum,
    input logic [767:0] cells_bus,
    input logic [ 63:0] busy,
    input logic [ 63:0] flushing,
    input logic         s1_valid,
    input logic [  1:0] s1_kind,
    input logic [  5:0] s1_voq,
    input logic         s1_sop,
    input logic         s1_eop,
    input logic [  5:0] s1_len,
    input logic         beat_valid,
    input logic         beat_sched,
    input logic         beat_hold,
    input logic         beat_fire,
    input logic [  1:0] take_q,
    input logic [  2:0] take_onehot_q
);

  localparam int NumVoq = 64;
  localparam int CntW = 12;
  localparam int AllCells = 2048;
  localparam int MaxPktCells = 32;
  localparam int PopLat = 3;
  localparam int PopSpacing = 4;
  localparam int SchedWait = 32;
  localparam int ChkEcc2 = 5;
  localparam logic [1:0] KindPop = 2'd1;
  localparam logic [1:0] KindApp = 2'd2;

  function automatic int queued_cells(logic [767:0] cells);
    int sum = 0;
    for (int v = 0; v < NumVoq; v++) begin
      sum += int'(cells[v*CntW+:CntW]);
    end
    return sum;
  endfunction

  // pop handshake
  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
      spr_pop_valid |-> cells_bus[spr_pop_voq*CntW+:CntW] != '0)
  else $error("rsf_ing pop of empty VOQ %0d", spr_pop_voq);

  for (genvar gap = 1; gap < PopSpacing; gap++) begin : g_spacing
    a_pop_spacing :
    assert property (@(posedge clk) disable iff (!rst_n)
        spr_pop_valid ##gap spr_pop_valid |-> spr_pop_voq != $past(
        spr_pop_voq, gap
    ))
    else $error("rsf_ing two pops of VOQ %0d within %0d cycles", spr_pop_voq, gap);
  end

  a_pop_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      spr_pop_valid |-> ##PopLat ing_cell_valid && ing_cell_tag == $past(
      spr_pop_tag, PopLat
  ))
  else $error("rsf_ing cell not returned %0d cycles after its pop", PopLat);

  a_cell_only_after_pop :
  assert property (@(posedge clk) disable iff (!rst_n) ing_cell_valid |-> $past(
      spr_pop_valid, PopLat
  ))
  else $error("rsf_ing cell returned without a pop");

  // host port
  a_tready_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sm_kill || !csr_enable || !run) |-> !s_axis_tready)
  else $error("rsf_ing tready while the port is closed");

  a_sched_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && beat_sched && !beat_hold |-> ##[0:SchedWait] (beat_fire || beat_hold))
  else $error("rsf_ing scheduled beat held for more than %0d cycles", SchedWait);

  a_take_copy :
  assert property (@(posedge clk) disable iff (!rst_n) take_onehot_q == 3'b001 << take_q)
  else $error("rsf_ing the two take indices disagree");

  // one user per RAM port
  a_link_write_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {in_init, pop, flush_go, ws_link, ws_append && !app_empty, ws_drop}
  ))
  else $error("rsf_ing two link RAM writes in one cycle");

  a_link_read_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({pop, flush_go, alloc_issue}))
  else $error("rsf_ing two link RAM reads in one cycle");

  a_cbuf_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && ws_store))
  else $error("rsf_ing cell write during a pop");

  a_no_pop_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) in_init |-> !spr_pop_valid)
  else $error("rsf_ing pop before the free list is built");

  a_table_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({pop, ws_append, flush_go}))
  else $error("rsf_ing two VOQ table requests in one cycle");

  // free list and spares
  a_sentinel :
  assert property (@(posedge clk) disable iff (!rst_n) free_count_q >= 12'd1)
  else $error("rsf_ing free list lost its last cell");

  a_spares :
  assert property (@(posedge clk) disable iff (!rst_n) spare_count_q <= 2'd2)
  else $error("rsf_ing spare count %0d", spare_count_q);

  a_append_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
      ws_append |-> pkt_len != '0 && pkt_len <= 6'(MaxPktCells))
  else $error("rsf_ing append of a packet with %0d cells", pkt_len);

  // Every cell is free, spare, queued or in the chain being written. A cell
  // popped or flushed last cycle is already free and still counted queued.
  a_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      run |-> int'(free_count_q) + int'(spare_count_q) + int'(alloc_busy_q)
              + int'(chain_len_q) + queued_cells(
      cells_bus
  ) == AllCells + int'(s1_valid && s1_kind != KindApp))
  else
    $error(
        "rsf_ing cell count broken: free %0d spare %0d chain %0d queued %0d",
        free_count_q,
        spare_count_q,
        chain_len_q,
        queued_cells(
            cells_bus
        )
    );

  // link RAM uncorrectable error reaches the flag one cycle on
  a_link_ecc2 :
  assert property (@(posedge clk) disable iff (!rst_n) link_double |=> ing_chk[ChkEcc2])
  else $error("rsf_ing link RAM double error not flagged");

  a_flush_owed :
  assert property (@(posedge clk) disable iff (!rst_n) flush_owed_sum < 9'd256)
  else $error("rsf_ing flushed cell count overflow");

  // Flush steps never meet a pop, a go or a started head
  a_flush_idle_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_go |-> !pop && !busy[flush_voq] && cells_bus[flush_voq*CntW+:CntW] != '0)
  else $error("rsf_ing flush step on a busy or empty VOQ %0d", flush_voq);

  a_flush_after_eop :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid && s1_kind != KindPop && s1_kind != KindApp |-> !busy[s1_voq])
  else $error("rsf_ing flush inside a started packet of VOQ %0d", s1_voq);

  // A packet is flushed whole: once its flush has begun it is neither
  // started nor popped, and the walk goes on to its EOP
  a_flushing_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (busy & flushing) == '0)
  else $error("rsf_ing VOQ head both started and flushing: %h", busy & flushing);

  a_flushing_not_popped :
  assert property (@(posedge clk) disable iff (!rst_n)
      spr_pop_valid |-> !flushing[spr_pop_voq])
  else $error("rsf_ing pop of VOQ %0d whose head is being flushed", spr_pop_voq);

  a_flush_step_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid && s1_kind != KindPop && s1_kind != KindApp && !s1_eop |=> flushing[$past(
      s1_voq
  )])
  else $error("rsf_ing flush of VOQ %0d stopped inside a packet", $past(s1_voq));

  // A disable leaves no head started or charged
  a_disable_drops_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !csr_enable [* 4] |-> busy == '0)
  else $error("rsf_ing VOQ heads still started after a disable: %h", busy);

  // Reference of the queued packet lengths, per VOQ, in append order. It
  // follows the table pipeline, so an append counts from its second stage.
  int unsigned lengths[NumVoq][$];
  bit started[NumVoq];
  logic [5:0] app_len_s1;

  // A head that is started or being flushed is left out
  function automatic int unsigned complete_cells(int v);
    int unsigned sum = 0;
    foreach (lengths[v][i]) sum += lengths[v][i];
    if ((started[v] || flushing[v]) && lengths[v].size() != 0) sum -= lengths[v][0];
    return sum;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int v = 0; v < NumVoq; v++) begin
        lengths[v].delete();
        started[v] = 0;
      end
    end else begin
      if (s1_valid && s1_kind == KindApp) begin
        lengths[s1_voq].push_back(app_len_s1);
      end else if (s1_valid) begin
        a_step_len :
        assert (lengths[s1_voq].size() != 0 && s1_len == 6'(lengths[s1_voq][0]))
        else
          $error(
              "rsf_ing VOQ %0d head length %0d, reference %0d",
              s1_voq,
              s1_len,
              lengths[s1_voq].size() ? lengths[s1_voq][0] : 0
          );
        a_step_sop :
        assert (s1_sop == !started[s1_voq])
        else $error("rsf_ing VOQ %0d SOP out of place", s1_voq);
        if (s1_eop) begin
          void'(lengths[s1_voq].pop_front());
          started[s1_voq] = 0;
        end else begin
          started[s1_voq] = 1;
        end
      end
      if (ws_append) begin
        a_app_empty_ref :
        assert (app_empty == (lengths[app_voq].size() == 0))
        else $error("rsf_ing VOQ %0d append sees empty %0b", app_voq, app_empty);
      end
      app_len_s1 <= pkt_len;
    end
  end

  // VOQ updates against the reference, one cycle after the table write
  logic [5:0] upd_ref_voq;
  int unsigned upd_ref_cells;
  int unsigned upd_ref_len;
  logic upd_ref_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_ref_valid <= 1'b0;
    end else begin
      upd_ref_valid <= s1_valid;
      upd_ref_voq   <= s1_voq;
    end
  end

  always @(negedge clk) begin
    if (rst_n && ing_voq_upd_valid) begin
      upd_ref_cells = complete_cells(int'(ing_voq_upd_voq));
      upd_ref_len   = (lengths[ing_voq_upd_voq].size() && !flushing[ing_voq_upd_voq]) ?
          lengths[ing_voq_upd_voq][0] : 0;
      a_upd_cells :
      assert (int'(ing_voq_upd_cells) == upd_ref_cells)
      else
        $error(
            "rsf_ing VOQ %0d update cells %0d, reference %0d",
            ing_voq_upd_voq,
            ing_voq_upd_cells,
            upd_ref_cells
        );
      a_upd_len :
      assert (int'(ing_voq_upd_head_len) == upd_ref_len)
      else
        $error(
            "rsf_ing VOQ %0d update head length %0d, reference %0d",
            ing_voq_upd_voq,
            ing_voq_upd_head_len,
            upd_ref_len
        );
      a_upd_nonempty :
      assert (ing_voq_nonempty[ing_voq_upd_voq] == (lengths[ing_voq_upd_voq].size() != 0))
      else $error("rsf_ing VOQ %0d nonempty flag disagrees", ing_voq_upd_voq);
      a_upd_sched_flag :
      assert (ing_voq_sched[ing_voq_upd_voq] == ing_voq_upd_head_sched)
      else $error("rsf_ing VOQ %0d scheduled flag disagrees", ing_voq_upd_voq);
      a_upd_next_len :
      assert (ing_voq_upd_next_len == '0 || (lengths[ing_voq_upd_voq].size() > 1 &&
              !flushing[ing_voq_upd_voq] &&
              int'(ing_voq_upd_next_len) == lengths[ing_voq_upd_voq][1]))
      else
        $error(
            "rsf_ing VOQ %0d update length behind the head %0d, reference %0d",
            ing_voq_upd_voq,
            ing_voq_upd_next_len,
            lengths[ing_voq_upd_voq].size() > 1 ? lengths[ing_voq_upd_voq][1] : 0
        );
    end
  end

  a_upd_after_change :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_voq_upd_valid |-> upd_ref_valid && ing_voq_upd_voq == upd_ref_voq)
  else $error("rsf_ing VOQ update without a table write");

  // Charge of the packet behind a busy head, kept from the go handshake at
  // the ports. A go given while the head is busy charges the packet behind,
  // and the EOP step of the head ends the charge. Busy is the design flag
  // that the flush checks above read as well.
  logic go_pending;
  logic [5:0] go_pending_voq;
  logic go_given;
  logic [NumVoq-1:0] charged;
  logic s1_eop_step;
  logic s1_flush_step;

  assign go_given = go_pending && crd_go_done && crd_go_ok;
  assign s1_eop_step = s1_valid && s1_kind != KindApp && s1_eop;
  assign s1_flush_step = s1_valid && s1_kind != KindPop && s1_kind != KindApp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_pending <= 1'b0;
      go_pending_voq <= '0;
      charged <= '0;
    end else begin
      if (spr_go_valid) begin
        go_pending <= 1'b1;
        go_pending_voq <= spr_go_voq;
      end else if (crd_go_done) begin
        go_pending <= 1'b0;
      end

      for (int v = 0; v < NumVoq; v++) begin
        automatic bit eop_here = s1_eop_step && s1_voq == v;
        automatic bit head_ends = eop_here && s1_kind == KindPop && !charged[v];
        if (go_given && go_pending_voq == v) begin
          charged[v] <= busy[v] && !head_ends;
        end else if (eop_here) begin
          charged[v] <= 1'b0;
        end
      end
    end
  end

  // The next head is named right after the EOP of the head, by a pop or by
  // a flush step, unless a flush step ends a head with a charged packet
  // behind. That packet had its go, so it stays flushing with no head shown
  // and is dropped whole, and rsf_crd must not see it as a fresh head.
  a_head_new_after_eop :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_eop_step && cells_bus[s1_voq*CntW+:CntW] > 12'd1
      && !(s1_flush_step && charged[s1_voq])
      |=> ing_voq_upd_valid && ing_voq_upd_head_new && ing_voq_upd_voq == $past(
      s1_voq
  ))
  else $error("rsf_ing next head of VOQ %0d not named after its EOP pop", $past(s1_voq));

  a_charged_flushed :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_eop_step && s1_flush_step && charged[s1_voq]
      |=> ing_voq_upd_valid && ing_voq_upd_voq == $past(
      s1_voq
  ) && !ing_voq_upd_head_new && ing_voq_upd_head_len == '0 && flushing[$past(
      s1_voq
  )])
  else $error("rsf_ing charged packet of VOQ %0d not kept flushing", $past(s1_voq));

  a_charged_behind :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_eop_step && charged[s1_voq] |-> cells_bus[s1_voq*CntW+:CntW] > 12'd1)
  else $error("rsf_ing VOQ %0d charged with no packet behind its head", s1_voq);

  a_head_new_on_append :
  assert property (@(posedge clk) disable iff (!rst_n)
      ws_append && app_empty
      |=> ##1 ing_voq_upd_valid && ing_voq_upd_head_new && ing_voq_upd_voq == $past(
      app_voq, 2
  ))
  else $error("rsf_ing append to empty VOQ %0d not named as a new head", $past(app_voq, 2));

  a_head_new_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_voq_upd_valid && ing_voq_upd_head_new
      |-> ing_voq_upd_head_len != '0 && ing_voq_upd_cells >= 12'(ing_voq_upd_head_len))
  else $error("rsf_ing head_new with a started or empty head");

  // per queue
  for (genvar v = 0; v < NumVoq; v++) begin : g_voq
    a_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
        ws_append && app_voq == v && !app_sched && $stable(
        csr_voq_cap
    ) |=> cells_bus[v*CntW+:CntW] <= csr_voq_cap)
    else $error("rsf_ing VOQ %0d passed its cap", v);

    a_credit_pop_after_go :
    assert property (@(posedge clk) disable iff (!rst_n)
        spr_pop_valid && spr_pop_voq == v && !ing_voq_sched[v] |-> busy[v])
    else $error("rsf_ing credit packet of VOQ %0d popped without a go", v);

    a_removed_not_popped :
    assert property (@(posedge clk) disable iff (!rst_n)
        spr_pop_valid && spr_pop_voq == v && (v / 4) >= int'(csr_ep_count) |-> busy[v])
    else $error("rsf_ing VOQ %0d of a removed destination popped", v);
  end

endmodule

bind rsf_ing rsf_ing_sva u_ing_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .s_axis_tready         (s_axis_tready),
    .csr_enable            (csr_enable),
    .csr_voq_cap           (csr_voq_cap),
    .csr_ep_count          (csr_ep_count),
    .sm_kill               (sm_kill),
    .spr_go_valid          (spr_go_valid),
    .spr_go_voq            (spr_go_voq),
    .crd_go_done           (crd_go_done),
    .crd_go_ok             (crd_go_ok),
    .spr_pop_valid         (spr_pop_valid),
    .spr_pop_voq           (spr_pop_voq),
    .spr_pop_tag           (spr_pop_tag),
    .ing_voq_upd_valid     (ing_voq_upd_valid),
    .ing_voq_upd_voq       (ing_voq_upd_voq),
    .ing_voq_upd_cells     (ing_voq_upd_cells),
    .ing_voq_upd_head_len  (ing_voq_upd_head_len),
    .ing_voq_upd_head_sched(ing_voq_upd_head_sched),
    .ing_voq_upd_head_new  (ing_voq_upd_head_new),
    .ing_voq_upd_next_len  (ing_voq_upd_next_len),
    .ing_voq_nonempty      (ing_voq_nonempty),
    .ing_voq_sched         (ing_voq_sched),
    .ing_cell_valid        (ing_cell_valid),
    .ing_cell_tag          (ing_cell_tag),
    .ing_cell_sop          (ing_cell_sop),
    .ing_cell_eop          (ing_cell_eop),
    .ing_chk               (ing_chk),
    .run                   (run),
    .in_init               (in_init),
    .pop                   (pop),
    .flush_go              (flush_go),
    .flush_voq             (u_flush.flush_voq),
    .ws_link               (ws_link),
    .ws_append             (ws_append),
    .ws_drop               (ws_drop),
    .ws_store              (ws_store),
    .app_empty             (app_empty),
    .app_voq               (ent_voq),
    .pkt_len               (pkt_len),
    .app_sched             (ent_sched),
    .alloc_issue           (u_link.alloc_issue),
    .free_count_q          (u_link.free_count_q),
    .spare_count_q         (spare_count_q),
    .alloc_busy_q          (u_link.alloc_busy_q),
    .chain_len_q           (chain_len_q),
    .link_double           (link_double),
    .flush_owed_sum        (flush_owed_sum),
    .cells_bus             (u_voq.cells_bus),
    .busy                  (u_voq.busy),
    .flushing              (u_voq.flushing),
    .s1_valid              (u_voq.s1_valid),
    .s1_kind               (u_voq.s1_kind),
    .s1_voq                (u_voq.s1_voq),
    .s1_sop                (u_voq.s1_sop),
    .s1_eop                (u_voq.s1_eop),
    .s1_len                (u_voq.len),
    .beat_valid            (u_rx.beat_valid),
    .beat_sched            (u_rx.sched),
    .beat_hold             (u_rx.hold),
    .beat_fire             (u_rx.fire),
    .take_q                (u_rx.take_q),
    .take_onehot_q         (u_rx.take_onehot_q)
);
