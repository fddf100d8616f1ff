// Bound checker for rsf_preg, loaded by its unit test only
module rsf_preg_sva #(
    parameter int WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             lat,
    input logic             en,
    input logic [WIDTH-1:0] d,
    input logic [WIDTH-1:0] value_q,
    input logic             parity_q,
    input logic             err
);

  logic             live_q;
  logic             written_q;
  logic             lat_q;
  logic             err_q;
  logic [WIDTH-1:0] d_q;
  logic [  WIDTH:0] stored_q;
  logic             upset;

  // previous cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q    <= 1'b1;
      written_q <= en;
      lat_q     <= lat;
      err_q     <= err;
      d_q       <= d;
      stored_q  <= {value_q, parity_q};
    end
  end

  assign upset = live_q && !written_q && $countones({value_q, parity_q} ^ stored_q) == 1;

  // A stored bit that changes without a write is flagged in the same cycle.
  a_upset_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) upset && !err_q |-> err)
  else $error("rsf_preg single upset not flagged");

  a_latent_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_q && written_q && lat_q && value_q == d_q |-> err)
  else $error("rsf_preg latent write not flagged");

endmodule

// Every rsf_preg in the design would carry these, so only the unit test
// loads this bind and the fault campaigns are left alone.
bind rsf_preg rsf_preg_sva #(
    .WIDTH(WIDTH)
) u_preg_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .lat     (lat),
    .en      (en),
    .d       (d),
    .value_q (value_q),
    .parity_q(parity_q),
    .err     (err)
);
