// Parity-protected register for control and configuration state.
// Parity is taken on the next value and stored with it, and the current
// value is checked against the stored parity in every cycle. A high lat
// stores the parity inverted, so the checker can be seen to fire.
module rsf_preg #(
    parameter integer WIDTH = 1,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             lat,
    input  wire             en,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q,
    output wire             err
);

  reg  [WIDTH-1:0] value_q;
  reg              parity_q;
  wire             parity_d;

  assign parity_d = (^d) ^ lat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value_q  <= RESET_VALUE;
      parity_q <= ^RESET_VALUE;
    end else if (en) begin
      value_q  <= d;
      parity_q <= parity_d;
    end
  end

  assign q   = value_q;
  assign err = (^value_q) ^ parity_q;

endmodule
