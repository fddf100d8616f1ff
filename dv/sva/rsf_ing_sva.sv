// Bound checker for rsf_ing: pop handshake, port sharing, cell conservation
module rsf_ing_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         s_axis_tready,
    input logic         csr_enable,
    input logic [ 11:0] csr_voq_cap,
    input logic         sm_kill,
    input logic         spr_pop_valid,
    input logic [  5:0] spr_pop_voq,
    input logic [  1:0] spr_pop_tag,
    input logic [767:0] ing_voq_cells,
    input logic [383:0] ing_voq_head_len,
    input logic         ing_cell_valid,
    input logic [  1:0] ing_cell_tag,
    input logic         run,
    input logic         in_init,
    input logic         pop,
    input logic         ws_link,
    input logic         ws_append,
    input logic         ws_drop,
    input logic         ws_store,
    input logic         app_empty,
    input logic [  5:0] pkt_len,
    input logic         alloc_issue,
    input logic [ 11:0] free_count_q,
    input logic [  1:0] spare_count_q,
    input logic         alloc_busy_q,
    input logic [  5:0] chain_len_q
);

  localparam int NumVoq = 64;
  localparam int CntW = 12;
  localparam int LenW = 6;
  localparam int AllCells = 2048;
  localparam int MaxPktCells = 32;
  localparam int PopLat = 3;
  localparam int PopSpacing = 4;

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
      spr_pop_valid |-> ing_voq_cells[spr_pop_voq*CntW+:CntW] != '0)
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

  // host port closed
  a_tready_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sm_kill || !csr_enable || !run) |-> !s_axis_tready)
  else $error("rsf_ing tready while the port is closed");

  // one user per RAM port
  a_link_write_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {in_init, pop, ws_link, ws_append && !app_empty, ws_drop}
  ))
  else $error("rsf_ing two link RAM writes in one cycle");

  a_link_read_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && alloc_issue))
  else $error("rsf_ing pop and allocation share the link read port");

  a_cbuf_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && ws_store))
  else $error("rsf_ing cell write during a pop");

  a_no_pop_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) in_init |-> !spr_pop_valid)
  else $error("rsf_ing pop before the free list is built");

  // free list and spares
  a_sentinel :
  assert property (@(posedge clk) disable iff (!rst_n) free_count_q >= 12'd1)
  else $error("rsf_ing free list lost its last cell");

  a_spares :
  assert property (@(posedge clk) disable iff (!rst_n) spare_count_q <= 2'd2)
  else $error("rsf_ing spare count %0d", spare_count_q);

  a_append_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
      ws_append |-> pkt_len != '0 && pkt_len <= LenW'(MaxPktCells))
  else $error("rsf_ing append of a packet with %0d cells", pkt_len);

  // every cell is free, spare, queued or in the chain being written
  a_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      run |-> int'(free_count_q) + int'(spare_count_q) + int'(alloc_busy_q)
              + int'(chain_len_q) + queued_cells(
      ing_voq_cells
  ) == AllCells)
  else
    $error(
        "rsf_ing cell count broken: free %0d spare %0d chain %0d queued %0d",
        free_count_q,
        spare_count_q,
        chain_len_q,
        queued_cells(
            ing_voq_cells
        )
    );

  // per queue
  for (genvar v = 0; v < NumVoq; v++) begin : g_voq
    a_head_len :
    assert property (@(posedge clk) disable iff (!rst_n)
        ing_voq_cells[v*CntW+:CntW] != '0
        |-> ing_voq_head_len[v*LenW+:LenW] inside {[1 : MaxPktCells]})
    else $error("rsf_ing VOQ %0d head length %0d", v, ing_voq_head_len[v*LenW+:LenW]);

    a_cap :
    assert property (@(posedge clk) disable iff (!rst_n) ($stable(
        csr_voq_cap
    ) && $past(
        ing_voq_cells[v*CntW+:CntW]
    ) <= csr_voq_cap) |-> ing_voq_cells[v*CntW+:CntW] <= csr_voq_cap)
    else $error("rsf_ing VOQ %0d passed its cap", v);
  end

endmodule

bind rsf_ing rsf_ing_sva u_ing_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axis_tready   (s_axis_tready),
    .csr_enable      (csr_enable),
    .csr_voq_cap     (csr_voq_cap),
    .sm_kill         (sm_kill),
    .spr_pop_valid   (spr_pop_valid),
    .spr_pop_voq     (spr_pop_voq),
    .spr_pop_tag     (spr_pop_tag),
    .ing_voq_cells   (ing_voq_cells),
    .ing_voq_head_len(ing_voq_head_len),
    .ing_cell_valid  (ing_cell_valid),
    .ing_cell_tag    (ing_cell_tag),
    .run             (run),
    .in_init         (in_init),
    .pop             (pop),
    .ws_link         (ws_link),
    .ws_append       (ws_append),
    .ws_drop         (ws_drop),
    .ws_store        (ws_store),
    .app_empty       (app_empty),
    .pkt_len         (pkt_len),
    .alloc_issue     (alloc_issue),
    .free_count_q    (free_count_q),
    .spare_count_q   (spare_count_q),
    .alloc_busy_q    (alloc_busy_q),
    .chain_len_q     (chain_len_q)
);
