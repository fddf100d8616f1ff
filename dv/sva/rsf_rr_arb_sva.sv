// Bound checker for rsf_rr_arb: one-hot grant within the requests
module rsf_rr_arb_sva #(
    parameter int N     = 4,
    parameter int IDX_W = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic [    N-1:0] req,
    input logic [    N-1:0] grant,
    input logic [IDX_W-1:0] grant_idx,
    input logic             any
);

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

endmodule
