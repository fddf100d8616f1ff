// Bound checker for the source arbiter of rsf_crd: service of the control cells
module rsf_crd_src_arb_sva #(
    parameter int LANE_WAIT = 3
) (
    input logic       clk,
    input logic       rst_n,
    input logic       lane_valid,
    input logic       lane_ready,
    input logic       lane_done,
    input logic       take_lane,
    input logic       take_ing,
    input logic       take_go,
    input logic       scan_active,
    input logic       unsync_active,
    input logic [4:0] ing_count,
    input logic       upd_ready
);

  localparam logic [4:0] Urgent = 5'd8;
  localparam logic [4:0] WalkMax = 5'd1;

  int unsigned wait_q;
  logic        walk_open_q;

  // Cycles a control cell has waited, counted only while nothing outranks it
  // but the go and the update in turn.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_q <= 0;
    else if (!lane_ready || take_lane || scan_active || unsync_active || ing_count >= Urgent)
      wait_q <= 0;
    else wait_q <= wait_q + 1;
  end

  // rsf_spr asks for a go at most once per six cycles, so a waiting cell
  // loses at most one slot to a go and one to an update.
  a_lane_wait :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q < LANE_WAIT - 1 || !lane_ready ||
                                                       take_lane || scan_active || unsync_active ||
                                                       ing_count >= Urgent)
  else $error("rsf_crd control cell waited %0d cycles for the source pipeline", wait_q + 1);

  // All grant lanes of a cell go in the slot that takes it, and a cell
  // without a valid lane is released without one.
  a_cell_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n) take_lane |-> lane_done)
  else $error("rsf_crd control cell took more than one source slot");

  a_cell_done :
  assert property (@(posedge clk) disable iff (!rst_n) lane_done |-> lane_valid && (take_lane || !lane_ready))
  else $error("rsf_crd control cell released before its grant lanes were taken");

  // The flush walk may step only after a cycle with no cell waiting and at
  // most one update queued.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_open_q <= 1'b0;
    else walk_open_q <= !lane_ready && ing_count <= WalkMax;
  end

  a_walk_hold :
  assert property (@(posedge clk) disable iff (!rst_n) upd_ready == walk_open_q)
  else $error("rsf_crd upd_ready does not follow the flush walk rule");

  // After an update, a waiting cell is next unless the queue is urgent.
  a_lane_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      (take_ing && lane_ready && ing_count < Urgent) ##1
      (lane_ready && !take_go && !scan_active && !unsync_active) |-> take_lane)
  else $error("rsf_crd update taken twice while a control cell waited");

endmodule

bind rsf_crd_src_arb rsf_crd_src_arb_sva u_src_arb_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .lane_valid   (lane_valid),
    .lane_ready   (lane_ready),
    .lane_done    (lane_done),
    .take_lane    (take_lane),
    .take_ing     (take_ing),
    .take_go      (take_go),
    .scan_active  (scan_active),
    .unsync_active(unsync_active),
    .ing_count    (ing_count),
    .upd_ready    (upd_ready)
);
