// Interrupt status, enable and the registered irq output
module rsf_csr_irq (
    clk,
    rst_n,
    lat,
    drop_evt,
    ecc_corr_evt,
    spr_plane_up,
    cal_pulse_offgrid,
    cal_pulse_missing,
    cal_tb_loaded,
    cal_swapped,
    crd_peer_restart_evt,
    sm_fault,
    status_clear,
    enable_we,
    enable_d,
    int_status,
    int_enable,
    irq,
    err
);

  // The shared include files hold constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  `include "rsf_regs.vh"
  `include "rsf_drop.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PrevW = RSF_NUM_PLANES + 1;

  input wire clk;
  input wire rst_n;
  input wire lat;
  input wire [RSF_NUM_DROPS-1:0] drop_evt;
  input wire ecc_corr_evt;
  input wire [RSF_NUM_PLANES-1:0] spr_plane_up;
  input wire cal_pulse_offgrid;
  input wire cal_pulse_missing;
  input wire cal_tb_loaded;
  input wire cal_swapped;
  input wire crd_peer_restart_evt;
  input wire sm_fault;
  input wire [RSF_INT_W-1:0] status_clear;
  input wire enable_we;
  input wire [RSF_INT_W-1:0] enable_d;
  output wire [RSF_INT_W-1:0] int_status;
  output wire [RSF_INT_W-1:0] int_enable;
  output wire irq;
  output wire err;

  wire [         PrevW-1:0] prev_q;
  wire [RSF_NUM_PLANES-1:0] plane_up_prev;
  wire                      fault_prev;
  wire [     RSF_INT_W-1:0] int_event;
  wire [     RSF_INT_W-1:0] status_q;
  wire [     RSF_INT_W-1:0] status_d;
  wire [     RSF_INT_W-1:0] enable_q;
  wire                      irq_q;
  wire                      prev_err;
  wire                      status_err;
  wire                      enable_err;

  // edge detection
  rsf_preg #(
      .WIDTH(PrevW)
  ) u_prev (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({spr_plane_up, sm_fault}),
      .q    (prev_q),
      .err  (prev_err)
  );

  assign plane_up_prev = prev_q[PrevW-1:1];
  assign fault_prev = prev_q[0];

  // events
  assign int_event[RSF_INT_DROP] = |drop_evt;
  assign int_event[RSF_INT_ECC_CORR] = ecc_corr_evt;
  assign int_event[RSF_INT_LINK_CRC] = drop_evt[RSF_DROP_RX_HDR_CRC] | drop_evt[RSF_DROP_RX_CTL_CRC];
  assign int_event[RSF_INT_PLANE_DOWN] = |(plane_up_prev & ~spr_plane_up);
  assign int_event[RSF_INT_PLANE_UP] = |(~plane_up_prev & spr_plane_up);
  assign int_event[RSF_INT_PULSE_OFFGRID] = cal_pulse_offgrid;
  assign int_event[RSF_INT_PULSE_MISSING] = cal_pulse_missing;
  assign int_event[RSF_INT_LOCKED] = cal_tb_loaded;
  assign int_event[RSF_INT_CAL_SWAPPED] = cal_swapped;
  assign int_event[RSF_INT_PEER_RESTART] = crd_peer_restart_evt;
  assign int_event[RSF_INT_FAULT] = sm_fault & ~fault_prev;

  // status and enable
  // The event is ORed in after the clear to keep an event that meets its
  // clearing write.
  assign status_d = (status_q & ~status_clear) | int_event;

  rsf_preg #(
      .WIDTH(RSF_INT_W)
  ) u_status (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (status_d),
      .q    (status_q),
      .err  (status_err)
  );

  rsf_preg #(
      .WIDTH(RSF_INT_W + 1)
  ) u_enable (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({enable_we ? enable_d : enable_q, |(status_q & enable_q)}),
      .q    ({enable_q, irq_q}),
      .err  (enable_err)
  );

  assign int_status = status_q;
  assign int_enable = enable_q;
  assign irq = irq_q;
  assign err = prev_err | status_err | enable_err;

endmodule
