// Bound checker for rsf_seqcmp_chk: modulo-4096 order and the vector test
module rsf_seqcmp_chk_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        lat,
    input logic        use_valid,
    input logic [11:0] a,
    input logic [11:0] b,
    input logic [11:0] diff,
    input logic        a_behind_b,
    input logic        equal,
    input logic        err,
    input logic        tv_done
);

  logic ahead;
  logic lat_seen;

  // a is ahead of b when (a - b) mod 4096 lies in 1 to 2047
  assign ahead = (a > b && a - b <= 12'd2047) || (a < b && b - a >= 12'd2049);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lat_seen <= 1'b0;
    end else begin
      lat_seen <= lat_seen || lat;
    end
  end

  a_diff :
  assert property (@(posedge clk) disable iff (!rst_n)
      use_valid |-> 13'(diff) == ((a >= b) ? 13'(a) - 13'(b) : 13'd4096 + 13'(a) - 13'(b)))
  else $error("rsf_seqcmp_chk diff %h for %h - %h", diff, a, b);

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      use_valid |-> equal == (a == b) && ahead == (!a_behind_b && !equal))
  else $error("rsf_seqcmp_chk order of %h and %h", a, b);

  // The vector table must pass on a healthy subtractor and fail under lat.
  a_no_false_alarm :
  assert property (@(posedge clk) disable iff (!rst_n) !lat_seen |-> !err)
  else $error("rsf_seqcmp_chk test failed with no latent input");

  a_latent_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) tv_done && $past(lat) |-> err)
  else $error("rsf_seqcmp_chk latent input not flagged");

endmodule
