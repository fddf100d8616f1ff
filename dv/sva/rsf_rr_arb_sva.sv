// Bound checker for rsf_rr_arb: one-hot grant within the requests
module rsf_rr_arb_sva #(
    parameter int N     = 4,
    parameter int IDX_W = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic [    N-1:0] req,
    input logic             advance,
    input logic [    N-1:0] grant,
    input logic [IDX_W-1:0] grant_idx,
    input logic             any
);

  logic [IDX_W:0] waits     [N];
  logic           wait_over;

  // advanced grants to others while a request is held
  always_ff @(posedge clk or negedge rst_n) begin
    for (int i = 0; i < N; i++) begin
      if (!rst_n || !req[i] || (advance && grant[i])) begin
        waits[i] <= '0;
      end else if (advance && any) begin
        waits[i] <= waits[i] + 1'b1;
      end
    end
  end

  always_comb begin
    wait_over = 1'b0;
    for (int i = 0; i < N; i++) wait_over |= int'(waits[i]) >= N;
  end

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("rsf_rr_arb grant not one-hot");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
  else $error("rsf_rr_arb grant without request");

  a_any :
  assert property (@(posedge clk) disable iff (!rst_n) any == (req != '0) && any == (grant != '0))
  else $error("rsf_rr_arb any disagrees with req or grant");

  a_index :
  assert property (@(posedge clk) disable iff (!rst_n) !any || grant[grant_idx])
  else $error("rsf_rr_arb grant_idx does not name the grant");

  // A held request is granted at the latest by the N-th advanced grant.
  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !wait_over)
  else $error("rsf_rr_arb request passed over %0d times", N);

endmodule
