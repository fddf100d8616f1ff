// Bound checker for rsf_crd: window bound, credit space and the control offer
module rsf_crd_sva #(
    parameter int NUM_WIN = 64,
    parameter int NUM_VOQ = 64,
    parameter int SEQ_W   = 12,
    parameter int RES_W   = 10,
    parameter int PART_W  = 9,
    parameter int EP_W    = 4,
    parameter int WIN_W   = 6
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     csr_enable,
    input logic [       PART_W-1:0] csr_sched_part,
    input logic [NUM_WIN*SEQ_W-1:0] crd_win_limit,
    input logic [      NUM_WIN-1:0] crd_win_synced,
    input logic [NUM_WIN*SEQ_W-1:0] rob_win_freed,
    input logic                     crd_win_sync_valid,
    input logic [        WIN_W-1:0] crd_win_sync_win,
    input logic [        SEQ_W-1:0] crd_win_sync_seq,
    input logic                     crd_ctl_valid,
    input logic [         EP_W-1:0] crd_ctl_peer,
    input logic                     spr_ctl_ready,
    input logic [      NUM_VOQ-1:0] crd_voq_elig,
    input logic                     crd_quiet,
    input logic [        RES_W-1:0] reserved,
    input logic [NUM_WIN*SEQ_W-1:0] win_freed
);

  localparam int Window = 64;
  localparam int CreditCells = 512;
  localparam int SettleCycles = 16;

  logic        [RES_W-1:0] space;
  int unsigned             held_sum;
  int unsigned             rob_sum;
  logic                    part_raised_q;
  logic        [      4:0] since_sync_q  [NUM_WIN];

  assign space = RES_W'(CreditCells - csr_sched_part);

  // Rob may report the old freed point for a few cycles after a sync, so
  // the bound is checked on windows that have settled.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int w = 0; w < NUM_WIN; w++) since_sync_q[w] <= '0;
    end else begin
      for (int w = 0; w < NUM_WIN; w++) begin
        if (crd_win_sync_valid && crd_win_sync_win == WIN_W'(w)) since_sync_q[w] <= '0;
        else if (since_sync_q[w] != 5'(SettleCycles)) since_sync_q[w] <= since_sync_q[w] + 1'b1;
      end
    end
  end

  always_comb begin
    held_sum = 0;
    rob_sum  = 0;
    for (int w = 0; w < NUM_WIN; w++) begin
      held_sum += int'(SEQ_W'(crd_win_limit[w*SEQ_W+:SEQ_W] - win_freed[w*SEQ_W+:SEQ_W]));
      if (crd_win_synced[w] && since_sync_q[w] == 5'(SettleCycles)) begin
        rob_sum += int'(SEQ_W'(crd_win_limit[w*SEQ_W+:SEQ_W] - rob_win_freed[w*SEQ_W+:SEQ_W]));
      end
    end
  end

  // A larger scheduled partition can leave more credit out than the new
  // space until the windows drain, so the space check waits for that.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) part_raised_q <= 1'b0;
    else if (csr_sched_part > $past(csr_sched_part)) part_raised_q <= 1'b1;
    else if (reserved <= space) part_raised_q <= 1'b0;
  end

  for (genvar w = 0; w < NUM_WIN; w++) begin : g_win
    a_window_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        (crd_win_synced[w] && since_sync_q[w] == 5'(SettleCycles)) |->
        (SEQ_W'(crd_win_limit[w*SEQ_W+:SEQ_W] - rob_win_freed[w*SEQ_W+:SEQ_W]) <= SEQ_W'(Window)))
    else $error("rsf_crd window %0d: limit - freed above the window", w);

    a_sync_sets_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        (crd_win_sync_valid && crd_win_sync_win == WIN_W'(w)) |=>
        (crd_win_limit[w*SEQ_W+:SEQ_W] == $past(
        crd_win_sync_seq
    )))
    else $error("rsf_crd window %0d: limit not set by sync", w);
  end

  a_reserved_sum :
  assert property (@(posedge clk) disable iff (!rst_n) held_sum == int'(reserved))
  else $error("rsf_crd reserved space %0d differs from the window sum %0d", reserved, held_sum);

  a_credit_space :
  assert property (@(posedge clk) disable iff (!rst_n || part_raised_q) reserved <= space)
  else $error("rsf_crd reserved space %0d above the credit space %0d", reserved, space);

  a_credit_space_rob :
  assert property (@(posedge clk) disable iff (!rst_n || part_raised_q) rob_sum <= int'(space))
  else $error("rsf_crd granted space %0d beyond freed above the credit space", rob_sum);

  a_ctl_held :
  assert property (@(posedge clk) disable iff (!rst_n || !csr_enable)
        (crd_ctl_valid && !spr_ctl_ready) |=> (crd_ctl_valid && $stable(
      crd_ctl_peer
  )))
  else $error("rsf_crd control cell dropped before spr took it");

  a_quiet_no_elig :
  assert property (@(posedge clk) disable iff (!rst_n) crd_quiet |-> (crd_voq_elig == '0))
  else $error("rsf_crd VOQ eligible during the quiet period");

endmodule

bind rsf_crd rsf_crd_sva u_crd_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .csr_enable        (csr_enable),
    .csr_sched_part    (csr_sched_part),
    .crd_win_limit     (crd_win_limit),
    .crd_win_synced    (crd_win_synced),
    .rob_win_freed     (rob_win_freed),
    .crd_win_sync_valid(crd_win_sync_valid),
    .crd_win_sync_win  (crd_win_sync_win),
    .crd_win_sync_seq  (crd_win_sync_seq),
    .crd_ctl_valid     (crd_ctl_valid),
    .crd_ctl_peer      (crd_ctl_peer),
    .spr_ctl_ready     (spr_ctl_ready),
    .crd_voq_elig      (crd_voq_elig),
    .crd_quiet         (crd_quiet),
    .reserved          (u_dst.reserved),
    .win_freed         (u_dst.win_freed)
);
