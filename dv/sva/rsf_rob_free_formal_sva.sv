// Bound checker for rsf_rob_free: one owner per address, lowest free offered
module rsf_rob_free_formal_sva #(
    parameter int CELLS  = 512,
    parameter int ADDR_W = 9
) (
    input logic              clk,
    input logic              rst_n,
    input logic              alloc,
    input logic [ADDR_W-1:0] alloc_addr,
    input logic              alloc_any,
    input logic              free_a,
    input logic [ADDR_W-1:0] free_a_addr,
    input logic              free_b,
    input logic [ADDR_W-1:0] free_b_addr,
    input logic              free_c,
    input logic [ADDR_W-1:0] free_c_addr,
    input logic              double_free
);

  logic [ CELLS-1:0] model_free;
  logic [ CELLS-1:0] returned;
  logic [ADDR_W-1:0] model_lowest;
  logic              double_expected_q;

  // addresses returned in this cycle
  always_comb begin
    returned = '0;
    if (free_a) returned[free_a_addr] = 1'b1;
    if (free_b) returned[free_b_addr] = 1'b1;
    if (free_c) returned[free_c_addr] = 1'b1;
  end

  always_comb begin
    model_lowest = '0;
    for (int i = CELLS - 1; i >= 0; i--) begin
      if (model_free[i]) model_lowest = ADDR_W'(i);
    end
  end

  // owner of every address, a return wins over an allocation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_free        <= '1;
      double_expected_q <= 1'b0;
    end else begin
      double_expected_q <= (model_free & returned) != '0;
      if (alloc && alloc_any) model_free[alloc_addr] <= 1'b0;
      for (int i = 0; i < CELLS; i++) begin
        if (returned[i]) model_free[i] <= 1'b1;
      end
    end
  end

  a_alloc_owned :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_any || model_free[alloc_addr])
  else $error("rsf_rob_free offers address %0d, which is in use", alloc_addr);

  a_alloc_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_any == (model_free != '0) && (!alloc_any || alloc_addr == model_lowest))
  else $error("rsf_rob_free offers %0d, lowest free is %0d", alloc_addr, model_lowest);

  a_double_free :
  assert property (@(posedge clk) disable iff (!rst_n) double_free == double_expected_q)
  else $error("rsf_rob_free double free flag wrong");

endmodule

bind rsf_rob_free rsf_rob_free_formal_sva #(
    .CELLS (CELLS),
    .ADDR_W(ADDR_W)
) u_rob_free_formal_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .alloc      (alloc),
    .alloc_addr (alloc_addr),
    .alloc_any  (alloc_any),
    .free_a     (free_a),
    .free_a_addr(free_a_addr),
    .free_b     (free_b),
    .free_b_addr(free_b_addr),
    .free_c     (free_c),
    .free_c_addr(free_c_addr),
    .double_free(double_free)
);
