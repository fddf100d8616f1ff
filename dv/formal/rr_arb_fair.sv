// Formal harness of rsf_rr_arb: one-hot grant and a bounded wait
module rr_arb_fair #(
    parameter int N     = 64,
    parameter int IDX_W = 6
) (
    input logic         clk,
    input logic [N-1:0] req,
    input logic         advance
);

  logic             rst_n;
  logic             started = 1'b0;
  logic [    N-1:0] grant;
  logic [IDX_W-1:0] grant_idx;
  logic             any;
  logic             err;
  logic [IDX_W-1:0] watch;
  logic [  IDX_W:0] waits;
  int               distance;

  rsf_rr_arb #(
      .N    (N),
      .IDX_W(IDX_W)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .lat      (1'b0),
      .req      (req),
      .advance  (advance),
      .grant    (grant),
      .grant_idx(grant_idx),
      .any      (any),
      .err      (err)
  );

  // watch has no reset, so the solver picks it once and it holds
  always_ff @(posedge clk) started <= 1'b1;
  always_ff @(posedge clk) watch <= watch;
  assign rst_n = started;

  // advanced grants to others while the watched request is held
  always_ff @(posedge clk) begin
    if (!rst_n || !req[watch] || (advance && grant[watch])) begin
      waits <= '0;
    end else if (advance && any) begin
      waits <= waits + 1'b1;
    end
  end

  // Each grant to another requester moves the pointer strictly closer to
  // watch, which is what the induction needs to see.
  assign distance = (int'(watch) > int'(dut.pointer_q)) ? int'(watch) - int'(dut.pointer_q)
                  : int'(watch) + N - int'(dut.pointer_q);

  always_comb begin
    assume (int'(watch) < N);
    if (rst_n) begin
      assert ((grant & (grant - 1'b1)) == '0);
      assert ((grant & ~req) == '0);
      assert (any == (req != '0));
      assert (any == (grant != '0));
      assert (!any || grant[grant_idx]);
      assert (int'(dut.pointer_q) < N);
      assert (int'(waits) + distance <= N);
      assert (waits < (IDX_W + 1)'(N));
      assert (!err);
    end
  end

endmodule
