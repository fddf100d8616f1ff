// Bound checker for rsf_rob: handshakes, read latency and window invariants
module rsf_rob_sva (
    input logic          clk,
    input logic          rst_n,
    input logic          csr_enable,
    input logic          spr_rx_valid,
    input logic [  63:0] spr_rx_hdr,
    input logic          rob_rx_ready,
    input logic          rob_rel_valid,
    input logic [   5:0] rob_rel_win,
    input logic [   8:0] rob_rel_addr,
    input logic          rob_rel_null,
    input logic          rob_rel_flush,
    input logic          rsm_rel_ready,
    input logic          rsm_rd_valid,
    input logic [   8:0] rsm_rd_addr,
    input logic          rob_rd_ready,
    input logic          rob_rd_valid,
    input logic          rsm_free_valid,
    input logic          double_free,
    input logic          s1_write_go,
    input logic          s1_dup,
    input logic [ 767:0] expected_bus,
    input logic [ 767:0] freed_bus,
    input logic [4095:0] present_bus,
    input logic [  63:0] flush_pend_q
);

  localparam int NumWin = 64;
  localparam int Window = 64;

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
      {rob_rel_win, rob_rel_addr, rob_rel_null, rob_rel_flush}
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

  // Memory ownership
  a_no_double_free :
  assert property (@(posedge clk) disable iff (!rst_n) !double_free)
  else $error("rsf_rob address freed twice");

  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) s1_write_go |-> !s1_dup)
  else $error("rsf_rob accepted a cell over a present one");

  // Window bound, freed <= expected <= freed + 64 and presence only in
  // [expected, freed + 64)
  always @(posedge clk) begin
    if (rst_n) begin
      for (int w = 0; w < NumWin; w++) begin
        logic [11:0] outstanding;
        logic [63:0] row;
        logic [ 5:0] base;
        outstanding = expected_bus[12*w+:12] - freed_bus[12*w+:12];
        row = present_bus[Window*w+:Window];
        base = expected_bus[12*w+:6];
        a_window_bound :
        assert (outstanding <= 12'(Window))
        else $error("rsf_rob window %0d expected runs %0d past freed", w, outstanding);
        if (!flush_pend_q[w]) begin
          for (int d = 0; d < Window; d++) begin
            a_presence_range :
            assert (!(row[6'(base+d)] && (d >= Window - int'(outstanding))))
            else $error("rsf_rob window %0d present bit outside the window", w);
          end
        end
      end
    end
  end

endmodule

bind rsf_rob rsf_rob_sva u_rob_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .csr_enable    (csr_enable),
    .spr_rx_valid  (spr_rx_valid),
    .spr_rx_hdr    (spr_rx_hdr),
    .rob_rx_ready  (rob_rx_ready),
    .rob_rel_valid (rob_rel_valid),
    .rob_rel_win   (rob_rel_win),
    .rob_rel_addr  (rob_rel_addr),
    .rob_rel_null  (rob_rel_null),
    .rob_rel_flush (rob_rel_flush),
    .rsm_rel_ready (rsm_rel_ready),
    .rsm_rd_valid  (rsm_rd_valid),
    .rsm_rd_addr   (rsm_rd_addr),
    .rob_rd_ready  (rob_rd_ready),
    .rob_rd_valid  (rob_rd_valid),
    .rsm_free_valid(rsm_free_valid),
    .double_free   (double_free),
    .s1_write_go   (s1_write_go),
    .s1_dup        (s1_dup),
    .expected_bus  (expected_bus),
    .freed_bus     (freed_bus),
    .present_bus   (present_bus),
    .flush_pend_q  (flush_pend_q)
);
