// Plane link checks, bound into rsf_spr
module rsf_spr_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         csr_enable,
    input logic [  3:0] csr_plane_mask,
    input logic [  4:0] cal_phase,
    input logic         sm_kill,
    input logic [767:0] ing_voq_cells,
    input logic         ing_cell_valid,
    input logic [  1:0] ing_cell_tag,
    input logic         spr_pop_valid,
    input logic [  5:0] spr_pop_voq,
    input logic         spr_sent_valid,
    input logic [  5:0] spr_sent_voq,
    input logic         crd_ctl_valid,
    input logic [  3:0] crd_ctl_peer,
    input logic [495:0] crd_ctl_payload,
    input logic         spr_ctl_ready,
    input logic         spr_rx_valid,
    input logic         rob_rx_ready,
    input logic [  1:0] spr_rx_plane,
    input logic [ 63:0] spr_rx_hdr,
    input logic [511:0] spr_rx_data,
    input logic [  3:0] pl_tx_valid,
    input logic [  3:0] pl_rx_credit,
    input logic [  3:0] spr_plane_up,
    input logic [  3:0] spr_plane_active,
    input logic [  4:0] spr_drop_evt,
    input logic         ld_data,
    input logic [  1:0] ld_plane,
    input logic [  5:0] ld_voq,
    input logic [  3:0] load,
    input logic [  3:0] tx_credit_avail,
    input logic [ 63:0] peer_rx_mask,
    input logic [  3:0] head_grant,
    input logic [  3:0] head_valid
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [ 3:0][ 3:0] active_history;
  logic [ 3:0][63:0] mask_history;
  logic [ 3:0]       active_at_decision;
  logic [63:0]       mask_at_decision;

  always_ff @(posedge clk) begin
    active_history <= {active_history[2:0], spr_plane_active};
    mask_history   <= {mask_history[2:0], peer_rx_mask};
  end

  assign active_at_decision = active_history[3];
  assign mask_at_decision   = mask_history[3];

  // Pop toward ing and sequence use toward crd
  a_sent_with_pop :
  assert property (spr_pop_valid == spr_sent_valid && (!spr_pop_valid || spr_sent_voq == spr_pop_voq));

  a_pop_not_empty :
  assert property (spr_pop_valid |-> ing_voq_cells[12*spr_pop_voq+:12] != 12'd0);

  a_pop_spacing :
  assert property (spr_pop_valid |=> !(spr_pop_valid && spr_pop_voq == $past(
      spr_pop_voq, 1
  )) ##1 !(spr_pop_valid && spr_pop_voq == $past(
      spr_pop_voq, 2
  )) ##1 !(spr_pop_valid && spr_pop_voq == $past(
      spr_pop_voq, 3
  )));

  a_cell_returned :
  assert property (ld_data |-> ing_cell_valid && ing_cell_tag == ld_plane);

  // Control cells from crd are held until taken
  // The payload carries absolute fields and is rebuilt every cycle, so only
  // the request and its peer must hold.
  a_ctl_ready_valid :
  assert property (spr_ctl_ready |-> crd_ctl_valid);

  a_ctl_held :
  assert property (crd_ctl_valid && !spr_ctl_ready |=> crd_ctl_valid && $stable(crd_ctl_peer));

  // Cells toward rob
  a_rx_held :
  assert property (spr_rx_valid && !rob_rx_ready |=> spr_rx_valid && $stable(
      spr_rx_plane
  ) && $stable(
      spr_rx_hdr
  ) && $stable(
      spr_rx_data
  ));

  // Plane state
  a_active :
  assert property (spr_plane_active == (spr_plane_up & csr_plane_mask));

  a_drop_single :
  assert property ($onehot0(spr_drop_evt));

  a_kill :
  assert property (sm_kill |-> pl_tx_valid == 4'd0);

  a_no_credit_disabled :
  assert property (!csr_enable && $past(!csr_enable) |-> pl_rx_credit == 4'd0);

  a_head_pop :
  assert property ((head_grant & ~head_valid) == 4'd0);

  for (genvar p = 0; p < 4; p++) begin : g_plane
    a_cell_start_phase :
    assert property (load[p] |-> cal_phase == 5'(4 * p + 3));

    a_cell_with_credit :
    assert property (load[p] |-> tx_credit_avail[p]);

    a_cell_length :
    assert property (load[p] |=> (pl_tx_valid[p] || sm_kill) [* 18]);

    // The slot was chosen four cycles before the load
    a_data_on_shared_plane :
    assert property (load[p] && ld_data |-> active_at_decision[p] && mask_at_decision[4*ld_voq[5:2]+p]);
  end

endmodule

bind rsf_spr rsf_spr_sva u_spr_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .csr_enable      (csr_enable),
    .csr_plane_mask  (csr_plane_mask),
    .cal_phase       (cal_phase),
    .sm_kill         (sm_kill),
    .ing_voq_cells   (ing_voq_cells),
    .ing_cell_valid  (ing_cell_valid),
    .ing_cell_tag    (ing_cell_tag),
    .spr_pop_valid   (spr_pop_valid),
    .spr_pop_voq     (spr_pop_voq),
    .spr_sent_valid  (spr_sent_valid),
    .spr_sent_voq    (spr_sent_voq),
    .crd_ctl_valid   (crd_ctl_valid),
    .crd_ctl_peer    (crd_ctl_peer),
    .crd_ctl_payload (crd_ctl_payload),
    .spr_ctl_ready   (spr_ctl_ready),
    .spr_rx_valid    (spr_rx_valid),
    .rob_rx_ready    (rob_rx_ready),
    .spr_rx_plane    (spr_rx_plane),
    .spr_rx_hdr      (spr_rx_hdr),
    .spr_rx_data     (spr_rx_data),
    .pl_tx_valid     (pl_tx_valid),
    .pl_rx_credit    (pl_rx_credit),
    .spr_plane_up    (spr_plane_up),
    .spr_plane_active(spr_plane_active),
    .spr_drop_evt    (spr_drop_evt),
    .ld_data         (ld_data),
    .ld_plane        (ld_plane),
    .ld_voq          (ld_voq),
    .load            (load),
    .tx_credit_avail (tx_credit_avail),
    .peer_rx_mask    (peer_rx_mask),
    .head_grant      (head_grant),
    .head_valid      (head_valid)
);
