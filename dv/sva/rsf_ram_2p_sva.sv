// Bound checker for rsf_ram_2p: no write of one address on both ports
module rsf_ram_2p_sva #(
    parameter int ADDR_W = 11
) (
    input logic              clk,
    input logic              a_en,
    input logic              a_we,
    input logic [ADDR_W-1:0] a_addr,
    input logic              b_en,
    input logic              b_we,
    input logic [ADDR_W-1:0] b_addr
);

  a_no_write_collision :
  assert property (@(posedge clk) !(a_en && a_we && b_en && b_we && (a_addr == b_addr)))
  else $error("rsf_ram_2p both ports write address %h", a_addr);

endmodule
