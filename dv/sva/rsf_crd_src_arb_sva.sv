// Bound checker for the source arbiter of rsf_crd: service of the grant lanes
module rsf_crd_src_arb_sva #(
    parameter int LANE_WAIT = 3
) (
    input logic       clk,
    input logic       rst_n,
    input logic       lane_ready,
    input logic       take_lane,
    input logic       take_ing,
    input logic       take_go,
    input logic       scan_active,
    input logic       unsync_active,
    input logic [4:0] ing_count
);

  localparam logic [4:0] Urgent = 5'd8;

  int unsigned wait_q;

  // Cycles a grant lane has waited, counted only while nothing outranks it
  // but the go and the update in turn.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_q <= 0;
    else if (!lane_ready || take_lane || scan_active || unsync_active || ing_count >= Urgent)
      wait_q <= 0;
    else wait_q <= wait_q + 1;
  end

  // rsf_spr asks for a go at most once per six cycles, so a waiting lane
  // loses at most one slot to a go and one to an update.
  a_lane_wait :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q < LANE_WAIT - 1 || !lane_ready ||
                                                       take_lane || scan_active || unsync_active ||
                                                       ing_count >= Urgent)
  else $error("rsf_crd grant lane waited %0d cycles", wait_q + 1);

  // After an update, a waiting lane is next unless the queue is urgent.
  a_lane_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      (take_ing && lane_ready && ing_count < Urgent) ##1
      (lane_ready && !take_go && !scan_active && !unsync_active) |-> take_lane)
  else $error("rsf_crd update taken twice while a grant lane waited");

endmodule

bind rsf_crd_src_arb rsf_crd_src_arb_sva u_src_arb_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .lane_ready   (lane_ready),
    .take_lane    (take_lane),
    .take_ing     (take_ing),
    .take_go      (take_go),
    .scan_active  (scan_active),
    .unsync_active(unsync_active),
    .ing_count    (ing_count)
);
