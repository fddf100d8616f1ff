// Bound checker for rsf_sm: fault latency, stickiness and kill
module rsf_sm_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        csr_fail_silent,
    input logic [15:0] csr_tv_period,
    input logic [ 6:0] ing_chk,
    input logic [ 6:0] spr_chk,
    input logic [ 6:0] crd_chk,
    input logic [ 6:0] cal_chk,
    input logic [ 6:0] rob_chk,
    input logic [ 6:0] rsm_chk,
    input logic [ 6:0] csr_chk,
    input logic        sm_tv_req,
    input logic        sm_kill,
    input logic        sm_fault,
    input logic [55:0] sm_fault_status
);

  localparam logic [6:0] FaultMask = 7'b000_1111;

  wire [6:0] any_flag = ing_chk | spr_chk | crd_chk | cal_chk | rob_chk | rsm_chk | csr_chk;

  a_fault_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) |(any_flag & FaultMask) |=> sm_fault)
  else $error("rsf_sm fault late after a checker flag");

  a_fault_holds :
  assert property (@(posedge clk) disable iff (!rst_n) sm_fault |=> sm_fault)
  else $error("rsf_sm fault dropped before reset");

  a_kill :
  assert property (@(posedge clk) disable iff (!rst_n) sm_kill == (sm_fault && csr_fail_silent))
  else $error("rsf_sm kill disagrees with fault and fail-silent");

  a_status_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (sm_fault_status & $past(
      sm_fault_status
  )) == $past(
      sm_fault_status
  ))
  else $error("rsf_sm status bit cleared");

  a_tv_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      sm_tv_req && csr_tv_period > 16'd1 && $stable(
      csr_tv_period
  ) |=> !sm_tv_req)
  else $error("rsf_sm test-vector request longer than one cycle");

endmodule

bind rsf_sm rsf_sm_sva u_sm_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .csr_fail_silent(csr_fail_silent),
    .csr_tv_period  (csr_tv_period),
    .ing_chk        (ing_chk),
    .spr_chk        (spr_chk),
    .crd_chk        (crd_chk),
    .cal_chk        (cal_chk),
    .rob_chk        (rob_chk),
    .rsm_chk        (rsm_chk),
    .csr_chk        (csr_chk),
    .sm_tv_req      (sm_tv_req),
    .sm_kill        (sm_kill),
    .sm_fault       (sm_fault),
    .sm_fault_status(sm_fault_status)
);
