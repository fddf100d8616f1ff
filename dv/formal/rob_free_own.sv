// Formal harness of rsf_rob_free at two map words. A watched address is owned
// by the free map or by the pipeline, never by both, and is never lost.
module rob_free_own #(
    parameter int CELLS  = 128,
    parameter int ADDR_W = 7
) (
    input logic              clk,
    input logic              alloc,
    input logic              free_a,
    input logic [ADDR_W-1:0] free_a_addr,
    input logic              free_b,
    input logic [ADDR_W-1:0] free_b_addr,
    input logic              free_c,
    input logic [ADDR_W-1:0] free_c_addr
);

  logic              rst_n;
  logic              started = 1'b0;
  logic [ADDR_W-1:0] alloc_addr;
  logic              alloc_any;
  logic              double_free;
  logic              err;
  logic [ADDR_W-1:0] watch;
  logic              watch_free;
  logic              watch_taken;
  logic              watch_returned;
  logic              watch_double_q;
  logic              any_double_q;

  rsf_rob_free #(
      .CELLS (CELLS),
      .ADDR_W(ADDR_W)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .lat        (1'b0),
      .alloc      (alloc),
      .alloc_addr (alloc_addr),
      .alloc_any  (alloc_any),
      .free_a     (free_a),
      .free_a_addr(free_a_addr),
      .free_b     (free_b),
      .free_b_addr(free_b_addr),
      .free_c     (free_c),
      .free_c_addr(free_c_addr),
      .double_free(double_free),
      .err        (err)
  );

  // watch has no reset, so the solver picks it once and it holds
  always_ff @(posedge clk) started <= 1'b1;
  always_ff @(posedge clk) watch <= watch;
  assign rst_n = started;

  // owner of the watched address, a return wins over an allocation
  assign watch_taken = alloc && alloc_any && alloc_addr == watch;
  assign watch_returned = (free_a && free_a_addr == watch) || (free_b && free_b_addr == watch)
                        || (free_c && free_c_addr == watch);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_free     <= 1'b1;
      watch_double_q <= 1'b0;
      any_double_q   <= 1'b0;
    end else begin
      watch_free     <= (watch_free && !watch_taken) || watch_returned;
      watch_double_q <= watch_free && watch_returned;
      any_double_q   <= any_double_q || double_free;
    end
  end

  // The pipeline allocates only while an address is free and never frees one
  // address on two ports in the same cycle.
  always_comb begin
    if (rst_n) begin
      assume (!alloc || alloc_any);
      assume (!(free_a && free_b && free_a_addr == free_b_addr));
      assume (!(free_a && free_c && free_a_addr == free_c_addr));
      assume (!(free_b && free_c && free_b_addr == free_c_addr));
    end
  end

  // A double free raises double_free, which is a fault. The free count then
  // runs ahead of the map, so ownership and the detection of a double free
  // are only promised until the first one.
  always_comb begin
    if (rst_n) begin
      assert (!err);
      if (!any_double_q) assert (!watch_double_q || double_free);
      if (!any_double_q && !double_free) begin
        assert (dut.map_q[watch] == watch_free);
        assert (!(alloc_any && alloc_addr == watch) || watch_free);
        assert (!watch_free || (alloc_any && alloc_addr <= watch));
        assert ($countones(dut.map_q) == dut.count_q);
      end
    end
  end

endmodule
