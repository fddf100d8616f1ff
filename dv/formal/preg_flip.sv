// Formal harness of rsf_preg. The sby script inverts one stored bit of value
// or parity while flip_sel names it, which the flop then keeps like an upset.
module preg_flip #(
    parameter int             WIDTH       = 8,
    parameter     [WIDTH-1:0] RESET_VALUE = 8'hA5
) (
    input logic             clk,
    input logic             en,
    input logic [WIDTH-1:0] d,
    input logic             lat,
    input logic [      3:0] flip_sel
);

  logic             rst_n;
  logic             started = 1'b0;
  logic [WIDTH-1:0] q;
  logic             err;
  logic [WIDTH-1:0] model_q;
  logic             model_bad;
  logic             flipped;
  logic             upset;
  logic             upset_held;

  rsf_preg #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (en),
      .d    (d),
      .q    (q),
      .err  (err)
  );

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  // one upset per run, after reset, held until the next write
  assign upset = (flip_sel != '0) || upset_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_q    <= RESET_VALUE;
      model_bad  <= 1'b0;
      flipped    <= 1'b0;
      upset_held <= 1'b0;
    end else begin
      if (en) begin
        model_q   <= d;
        model_bad <= lat;
      end
      flipped    <= flipped || (flip_sel != '0);
      upset_held <= upset && !en;
    end
  end

  always_comb begin
    assume (flip_sel <= 4'(WIDTH + 1));
    assume (!flipped || flip_sel == '0);
    assume (rst_n || flip_sel == '0);
    if (rst_n) begin
      assert (err == (model_bad ^ upset));
      assert (upset || q == model_q);
      assert (!upset || $countones(q ^ model_q) <= 1);
    end
  end

endmodule
