// Safety monitor.
// Every checker flag is registered into a sticky status bit per unit and
// checker class, and a flag of a fault class raises fault in the next cycle
// until reset. The monitor's own state is parity protected and reports into
// its own unit slot. It also paces the test-vector requests.
module rsf_sm (
    clk,
    rst_n,
    latent_fault,
    csr_fail_silent,
    csr_tv_period,
    ing_chk,
    spr_chk,
    crd_chk,
    cal_chk,
    rob_chk,
    rsm_chk,
    csr_chk,
    sm_latent,
    sm_tv_req,
    sm_kill,
    sm_fault,
    sm_fault_status
);

  // The shared include files hold constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  `include "rsf_drop.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire latent_fault;
  input wire csr_fail_silent;
  input wire [RSF_TMO_W-1:0] csr_tv_period;
  input wire [RSF_CHK_W-1:0] ing_chk;
  input wire [RSF_CHK_W-1:0] spr_chk;
  input wire [RSF_CHK_W-1:0] crd_chk;
  input wire [RSF_CHK_W-1:0] cal_chk;
  input wire [RSF_CHK_W-1:0] rob_chk;
  input wire [RSF_CHK_W-1:0] rsm_chk;
  input wire [RSF_CHK_W-1:0] csr_chk;
  output wire sm_latent;
  output wire sm_tv_req;
  output wire sm_kill;
  output wire sm_fault;
  output wire [RSF_NUM_UNITS*RSF_CHK_W-1:0] sm_fault_status;

  localparam integer StatusW = RSF_NUM_UNITS * RSF_CHK_W;

  wire [      StatusW-1:0] flags;
  wire [    RSF_CHK_W-1:0] sm_flags;
  wire [RSF_NUM_UNITS-1:0] status_err;
  wire                     latent_err;
  wire                     own_err;
  wire                     fault_err;
  wire                     pace_err;
  wire                     tv_req_err;
  wire                     fault_q;
  wire                     fault_d;
  wire                     fault_hit;
  wire [    RSF_TMO_W-1:0] pace_q;
  wire [    RSF_TMO_W-1:0] pace_d;
  wire                     pace_wrap;
  wire                     tv_req_q;

  // latent-fault input
  // Registered once to drive the wide fan-out to every parity register and
  // checksum generator from a flop.
  rsf_preg #(
      .WIDTH(1)
  ) u_latent (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (latent_fault),
      .q    (sm_latent),
      .err  (latent_err)
  );

  // own checker flags
  assign own_err = (|status_err) | latent_err | fault_err | pace_err | tv_req_err;
  assign sm_flags = {{(RSF_CHK_W - 1) {1'b0}}, own_err} << RSF_CHK_PARITY;

  assign flags[RSF_UNIT_ING*RSF_CHK_W+:RSF_CHK_W] = ing_chk;
  assign flags[RSF_UNIT_SPR*RSF_CHK_W+:RSF_CHK_W] = spr_chk;
  assign flags[RSF_UNIT_CRD*RSF_CHK_W+:RSF_CHK_W] = crd_chk;
  assign flags[RSF_UNIT_CAL*RSF_CHK_W+:RSF_CHK_W] = cal_chk;
  assign flags[RSF_UNIT_ROB*RSF_CHK_W+:RSF_CHK_W] = rob_chk;
  assign flags[RSF_UNIT_RSM*RSF_CHK_W+:RSF_CHK_W] = rsm_chk;
  assign flags[RSF_UNIT_SM*RSF_CHK_W+:RSF_CHK_W] = sm_flags;
  assign flags[RSF_UNIT_CSR*RSF_CHK_W+:RSF_CHK_W] = csr_chk;

  // sticky status, one register per unit
  genvar unit;
  generate
    for (unit = 0; unit < RSF_NUM_UNITS; unit = unit + 1) begin : g_status
      wire [RSF_CHK_W-1:0] status_q;

      rsf_preg #(
          .WIDTH(RSF_CHK_W)
      ) u_status (
          .clk  (clk),
          .rst_n(rst_n),
          .lat  (sm_latent),
          .en   (1'b1),
          .d    (status_q | flags[unit*RSF_CHK_W+:RSF_CHK_W]),
          .q    (status_q),
          .err  (status_err[unit])
      );

      assign sm_fault_status[unit*RSF_CHK_W+:RSF_CHK_W] = status_q;
    end
  endgenerate

  // fault output
  // Taken from the raw flags rather than the sticky status, to show a flag on
  // fault in the next cycle.
  genvar check_unit;
  wire [RSF_NUM_UNITS-1:0] unit_hit;
  generate
    for (check_unit = 0; check_unit < RSF_NUM_UNITS; check_unit = check_unit + 1) begin : g_hit
      assign unit_hit[check_unit] = |(flags[check_unit*RSF_CHK_W+:RSF_CHK_W] & RSF_CHK_FAULT_MASK);
    end
  endgenerate

  assign fault_hit = |unit_hit;
  assign fault_d   = fault_q | fault_hit;

  rsf_preg #(
      .WIDTH(1)
  ) u_fault (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (fault_d),
      .q    (fault_q),
      .err  (fault_err)
  );

  assign sm_fault = fault_q;
  assign sm_kill = fault_q & csr_fail_silent;

  // test-vector pacing
  assign pace_wrap = (csr_tv_period != {RSF_TMO_W{1'b0}}) && (pace_q >= csr_tv_period - 1'b1);
  assign pace_d = (pace_wrap || csr_tv_period == {RSF_TMO_W{1'b0}}) ?
                  {RSF_TMO_W{1'b0}} : pace_q + 1'b1;

  rsf_preg #(
      .WIDTH(RSF_TMO_W)
  ) u_pace (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (pace_d),
      .q    (pace_q),
      .err  (pace_err)
  );

  rsf_preg #(
      .WIDTH(1)
  ) u_tv_req (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (pace_wrap),
      .q    (tv_req_q),
      .err  (tv_req_err)
  );

  assign sm_tv_req = tv_req_q;

endmodule
