// Round-robin arbiter with a combinational one-hot grant.
// Priority starts just after the index of the last advanced grant. The
// requests above the pointer and the plain requests are each reduced to
// their lowest set bit, and the masked result wins if it has any bit, which
// keeps the logic at adder depth for N up to 64.
module rsf_rr_arb #(
    parameter integer N     = 4,
    parameter integer IDX_W = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             lat,
    input  wire [    N-1:0] req,
    input  wire             advance,
    output wire [    N-1:0] grant,
    output wire [IDX_W-1:0] grant_idx,
    output wire             any,
    output wire             err
);

  localparam integer N_LAST = N - 1;
  localparam [IDX_W-1:0] LAST_INDEX = N_LAST[IDX_W-1:0];

  wire    [IDX_W-1:0] pointer_q;
  wire    [    N-1:0] above_pointer;
  wire    [    N-1:0] req_masked;
  wire    [    N-1:0] grant_masked;
  wire    [    N-1:0] grant_plain;
  reg     [IDX_W-1:0] index;
  integer             i;

  // requests after the pointer
  assign above_pointer = ({N{1'b1}} << pointer_q) << 1;

  assign req_masked    = req & above_pointer;
  assign grant_masked  = req_masked & (~req_masked + 1'b1);
  assign grant_plain   = req & (~req + 1'b1);
  assign grant         = (|req_masked) ? grant_masked : grant_plain;
  assign any           = |req;

  // one-hot to index
  always @* begin
    index = {IDX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      index = index | ({IDX_W{grant[i]}} & i[IDX_W-1:0]);
    end
  end

  assign grant_idx = index;

  rsf_preg #(
      .WIDTH      (IDX_W),
      .RESET_VALUE(LAST_INDEX)
  ) u_pointer (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (advance & any),
      .d    (index),
      .q    (pointer_q),
      .err  (err)
  );

endmodule
