// Endpoint state of the credit unit and its checker flags. After an enable
// the state machine holds the endpoint quiet for QUIET cycles of an active
// plane while the message block announces the restart, and then runs. The
// flags of the pipelines and the message block are merged into crd_chk
// here without a flop, because rsf_sm registers them.
module rsf_crd_ctl (
    clk,
    rst_n,
    lat,
    csr_enable,
    csr_quiet,
    spr_plane_active,
    run,
    quiet,
    clear,
    crd_quiet,
    src_parity_err,
    src_tvec_err,
    src_ecc1_err,
    src_ecc2_err,
    dst_parity_err,
    dst_tvec_err,
    dst_ecc1_err,
    dst_ecc2_err,
    sched_parity_err,
    msg_parity_err,
    msg_tvec_err,
    msg_fsm_err,
    crd_chk
);

  // The shared include files hold constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  `include "rsf_drop.vh"
  `include "rsf_fsm_codes.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire lat;
  input wire csr_enable;
  input wire [RSF_TMO_W-1:0] csr_quiet;
  input wire [RSF_NUM_PLANES-1:0] spr_plane_active;
  output wire run;
  output wire quiet;
  output wire clear;
  output wire crd_quiet;
  input wire src_parity_err;
  input wire src_tvec_err;
  input wire src_ecc1_err;
  input wire src_ecc2_err;
  input wire dst_parity_err;
  input wire dst_tvec_err;
  input wire dst_ecc1_err;
  input wire dst_ecc2_err;
  input wire sched_parity_err;
  input wire msg_parity_err;
  input wire msg_tvec_err;
  input wire msg_fsm_err;
  output wire [RSF_CHK_W-1:0] crd_chk;

  localparam [RSF_FSM_W-1:0] StDisabled = RSF_FSM_S1;
  localparam [RSF_FSM_W-1:0] StQuiet = RSF_FSM_S2;
  localparam [RSF_FSM_W-1:0] StRun = RSF_FSM_S3;

  wire [RSF_FSM_W-1:0] state_q;
  reg  [RSF_FSM_W-1:0] state_d;
  wire                 state_err;
  wire [RSF_TMO_W-1:0] quiet_q;
  reg  [RSF_TMO_W-1:0] quiet_d;
  wire                 quiet_err;
  reg                  state_bad;

  // endpoint state machine
  always @* begin
    state_d   = state_q;
    quiet_d   = quiet_q;
    state_bad = 1'b0;
    case (state_q)
      StDisabled: begin
        if (csr_enable) begin
          state_d = StQuiet;
          quiet_d = csr_quiet;
        end
      end
      StQuiet: begin
        if (!csr_enable) begin
          state_d = StDisabled;
        end else if (quiet_q == {RSF_TMO_W{1'b0}}) begin
          state_d = StRun;
        end else if (spr_plane_active != {RSF_NUM_PLANES{1'b0}}) begin
          // Count only while some plane is active, because announcements
          // need one and after reset no plane is up for several keepalive
          // periods.
          quiet_d = quiet_q - 1'b1;
        end
      end
      StRun: begin
        if (!csr_enable) begin
          state_d = StDisabled;
        end
      end
      default: begin
        state_bad = 1'b1;
      end
    endcase
  end

  rsf_preg #(
      .WIDTH      (RSF_FSM_W),
      .RESET_VALUE(StDisabled)
  ) u_state (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (state_d),
      .q    (state_q),
      .err  (state_err)
  );

  rsf_preg #(
      .WIDTH(RSF_TMO_W)
  ) u_quiet (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (quiet_d),
      .q    (quiet_q),
      .err  (quiet_err)
  );

  assign run = (state_q == StRun);
  assign quiet = (state_q == StQuiet);
  assign clear = (state_q == StDisabled);
  assign crd_quiet = !run;

  // checkers
  assign crd_chk[RSF_CHK_PARITY] = state_err || quiet_err || src_parity_err || dst_parity_err ||
                                   sched_parity_err || msg_parity_err;
  assign crd_chk[RSF_CHK_FSM] = state_bad || msg_fsm_err;
  assign crd_chk[RSF_CHK_TVEC] = src_tvec_err || dst_tvec_err || msg_tvec_err;
  assign crd_chk[RSF_CHK_RELCMP] = 1'b0;
  assign crd_chk[RSF_CHK_ECC1] = src_ecc1_err || dst_ecc1_err;
  assign crd_chk[RSF_CHK_ECC2] = src_ecc2_err || dst_ecc2_err;
  assign crd_chk[RSF_CHK_CRC] = 1'b0;

endmodule
