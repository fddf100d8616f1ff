// Slot selector for the four plane transmitters. We decide one cycle before
// each slot start, so the pop leaves from flops, and the choice travels down
// a short pipeline to the load three cycles later. A slot carries a control
// cell first, then a due keepalive, then the next cell of the credit packet
// being sprayed, and data only goes on planes the destination can hear.
module rsf_spr_sel (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         sm_latent,
    input  wire         sm_kill,
    input  wire         csr_enable,
    input  wire [  7:0] csr_class_mode,
    input  wire [  4:0] cal_phase,
    input  wire [ 63:0] crd_voq_elig,
    input  wire [767:0] crd_voq_next_seq,
    input  wire         crd_quiet,
    input  wire         crd_ctl_valid,
    input  wire [  3:0] crd_ctl_peer,
    input  wire [  3:0] crd_ctl_plane_mask,
    input  wire [383:0] ing_voq_head_len,
    input  wire [  3:0] plane_active,
    input  wire [  3:0] tx_credit_avail,
    input  wire [  3:0] tx_ka_due,
    input  wire [  3:0] rx_quiet,
    input  wire [ 63:0] peer_rx_mask,
    output wire         spr_pop_valid,
    output wire [  5:0] spr_pop_voq,
    output wire [  1:0] spr_pop_tag,
    output wire         spr_sent_valid,
    output wire [  5:0] spr_sent_voq,
    output wire         ld_valid,
    output wire [  1:0] ld_plane,
    output wire [  1:0] ld_kind,
    output wire [  5:0] ld_voq,
    output wire [ 11:0] ld_seq,
    output wire         sel_err
);

  `include "rsf_params.vh"
  `include "rsf_cell.vh"

  localparam integer KindW = 2;
  localparam integer StageW = 1 + RSF_PLANE_W + KindW + RSF_VOQ_W;
  localparam integer StageSeqW = StageW + RSF_SEQ_W;
  localparam integer HoldW = 3;
  localparam integer LenW = RSF_SIZE_W;
  localparam [HoldW-1:0] HoldCycles = 3'd6;
  localparam integer DecisionLead = 1;
  localparam integer Phase0Num = RSF_SLOT_CYCLES - DecisionLead;
  localparam integer Phase1Num = RSF_PLANE_OFFSET - DecisionLead;
  localparam integer Phase2Num = 2 * RSF_PLANE_OFFSET - DecisionLead;
  localparam integer Phase3Num = 3 * RSF_PLANE_OFFSET - DecisionLead;
  localparam [RSF_PHASE_W-1:0] DecidePhase0 = Phase0Num[RSF_PHASE_W-1:0];
  localparam [RSF_PHASE_W-1:0] DecidePhase1 = Phase1Num[RSF_PHASE_W-1:0];
  localparam [RSF_PHASE_W-1:0] DecidePhase2 = Phase2Num[RSF_PHASE_W-1:0];
  localparam [RSF_PHASE_W-1:0] DecidePhase3 = Phase3Num[RSF_PHASE_W-1:0];

  wire                         decide;
  reg     [   RSF_PLANE_W-1:0] plane;
  wire                         can_send;
  wire                         want_ctl;
  wire                         want_data;
  wire                         take_ctl;
  wire                         take_ka;
  wire                         ka_urgent;
  wire                         take_data;
  wire                         take_new;
  wire                         ctl_busy;
  wire    [RSF_NUM_PLANES-1:0] ctl_peer_mask;
  wire                         ctl_plane_ok;
  wire                         data_allowed;

  // Packet state
  wire                         pkt_active_q;
  reg                          pkt_active_d;
  wire    [     RSF_VOQ_W-1:0] pkt_voq_q;
  reg     [     RSF_VOQ_W-1:0] pkt_voq_d;
  wire    [          LenW-1:0] pkt_left_q;
  reg     [          LenW-1:0] pkt_left_d;
  wire    [         HoldW-1:0] hold_q;
  wire    [         HoldW-1:0] hold_d;

  // Arbitration
  reg     [   RSF_NUM_VOQ-1:0] gc_voq;
  reg     [   RSF_NUM_VOQ-1:0] dest_ok;
  reg     [   RSF_NUM_VOQ-1:0] blocked;
  wire    [   RSF_NUM_VOQ-1:0] request;
  wire    [   RSF_NUM_VOQ-1:0] gc_grant;
  wire    [   RSF_NUM_VOQ-1:0] be_grant;
  wire    [     RSF_VOQ_W-1:0] gc_idx;
  wire    [     RSF_VOQ_W-1:0] be_idx;
  wire                         gc_any;
  wire                         be_any;
  wire    [     RSF_VOQ_W-1:0] pick_voq;
  wire    [   RSF_NUM_VOQ-1:0] pick_grant;
  reg     [          LenW-1:0] pick_len;
  wire    [      RSF_EP_W-1:0] pkt_dest;

  // Pipeline
  reg     [         KindW-1:0] kind_d;
  wire    [        StageW-1:0] stage_s1;
  wire    [     StageSeqW-1:0] stage_s2;
  wire    [     StageSeqW-1:0] stage_s3;
  wire    [     StageSeqW-1:0] stage_s4;
  wire                         valid_s1;
  wire    [   RSF_PLANE_W-1:0] plane_s1;
  wire    [         KindW-1:0] kind_s1;
  wire    [     RSF_VOQ_W-1:0] voq_s1;
  wire    [     RSF_SEQ_W-1:0] seq_s1;
  wire    [               7:0] err_vec;
  integer                      v;

  // Decision cycle, one before each plane's slot start
  assign decide = (cal_phase == DecidePhase0) || (cal_phase == DecidePhase1) ||
                  (cal_phase == DecidePhase2) || (cal_phase == DecidePhase3);

  always @* begin
    if (cal_phase == DecidePhase1) begin
      plane = 2'd1;
    end else if (cal_phase == DecidePhase2) begin
      plane = 2'd2;
    end else if (cal_phase == DecidePhase3) begin
      plane = 2'd3;
    end else begin
      plane = 2'd0;
    end
  end

  // Candidate credit packets
  always @* begin
    for (v = 0; v < RSF_NUM_VOQ; v = v + 1) begin
      gc_voq[v]  = (csr_class_mode[RSF_MODE_W*(v%RSF_NUM_CLASSES)+:RSF_MODE_W] == RSF_MODE_GC);
      dest_ok[v] = peer_rx_mask[RSF_NUM_PLANES*(v/RSF_NUM_CLASSES)+{30'd0, plane}];
      blocked[v] = (hold_q != {HoldW{1'b0}}) && (pkt_voq_q == v[RSF_VOQ_W-1:0]);
    end
  end

  assign request = crd_voq_elig & dest_ok & ~blocked;

  rsf_rr_arb #(
      .N    (RSF_NUM_VOQ),
      .IDX_W(RSF_VOQ_W)
  ) u_arb_gc (
      .clk      (clk),
      .rst_n    (rst_n),
      .lat      (sm_latent),
      .req      (request & gc_voq),
      .advance  (take_new & gc_any),
      .grant    (gc_grant),
      .grant_idx(gc_idx),
      .any      (gc_any),
      .err      (err_vec[0])
  );

  rsf_rr_arb #(
      .N    (RSF_NUM_VOQ),
      .IDX_W(RSF_VOQ_W)
  ) u_arb_be (
      .clk      (clk),
      .rst_n    (rst_n),
      .lat      (sm_latent),
      .req      (request & ~gc_voq),
      .advance  (take_new & ~gc_any),
      .grant    (be_grant),
      .grant_idx(be_idx),
      .any      (be_any),
      .err      (err_vec[1])
  );

  assign pick_voq   = gc_any ? gc_idx : be_idx;
  assign pick_grant = gc_any ? gc_grant : be_grant;

  always @* begin
    pick_len = {LenW{1'b0}};
    for (v = 0; v < RSF_NUM_VOQ; v = v + 1) begin
      pick_len = pick_len | ({LenW{pick_grant[v]}} & ing_voq_head_len[LenW*v+:LenW]);
    end
  end

  assign pkt_dest = pkt_voq_q[RSF_VOQ_W-1:RSF_CLASS_W];

  // Slot decision
  assign can_send = decide && csr_enable && !sm_kill && tx_credit_avail[plane];
  assign data_allowed = plane_active[plane] && !crd_quiet;

  // Control cells also keep to planes the peer can hear, unless it shares
  // none with us, in which case any active plane is better than blocking
  assign ctl_peer_mask = peer_rx_mask[RSF_NUM_PLANES*crd_ctl_peer+:RSF_NUM_PLANES];
  assign ctl_plane_ok = ctl_peer_mask[plane] || ((ctl_peer_mask & plane_active) == 4'd0);
  assign want_ctl = crd_ctl_valid && crd_ctl_plane_mask[plane] && plane_active[plane] &&
                    ctl_plane_ok && !ctl_busy;
  assign want_data = data_allowed &&
                     (pkt_active_q ? peer_rx_mask[{pkt_dest, plane}] :
                                     (gc_any || be_any));
  assign take_ctl = can_send && want_ctl;

  // A due keepalive waits for an idle slot, unless the receiver of the plane
  // has heard nothing for a keepalive period. Then it goes ahead of data, so
  // one-way traffic cannot starve the plane of its own keepalives.
  assign ka_urgent = tx_ka_due[plane] && rx_quiet[plane];
  assign take_ka = can_send && !want_ctl && (ka_urgent || (tx_ka_due[plane] && !want_data));
  assign take_data = can_send && !want_ctl && !ka_urgent && want_data;
  assign take_new = take_data && !pkt_active_q;

  always @* begin
    if (take_ctl) begin
      kind_d = RSF_KIND_CTRL;
    end else if (take_ka) begin
      kind_d = RSF_KIND_KEEPALIVE;
    end else begin
      kind_d = RSF_KIND_CREDIT;
    end
  end

  // Packet progress
  always @* begin
    pkt_active_d = pkt_active_q;
    pkt_voq_d    = pkt_voq_q;
    pkt_left_d   = pkt_left_q;
    if (take_data) begin
      if (pkt_active_q) begin
        pkt_left_d   = pkt_left_q - 1'b1;
        pkt_active_d = (pkt_left_q != {{(LenW - 1) {1'b0}}, 1'b1});
      end else begin
        pkt_voq_d    = pick_voq;
        pkt_left_d   = pick_len - 1'b1;
        pkt_active_d = (pick_len > {{(LenW - 1) {1'b0}}, 1'b1});
      end
    end
  end

  rsf_preg #(
      .WIDTH(1 + RSF_VOQ_W + LenW)
  ) u_pkt (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (take_data),
      .d    ({pkt_active_d, pkt_voq_d, pkt_left_d}),
      .q    ({pkt_active_q, pkt_voq_q, pkt_left_q}),
      .err  (err_vec[2])
  );

  assign hold_d = take_data ? HoldCycles : (hold_q != {HoldW{1'b0}}) ? hold_q - 1'b1 : hold_q;

  rsf_preg #(
      .WIDTH(HoldW)
  ) u_hold (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (hold_d),
      .q    (hold_q),
      .err  (err_vec[3])
  );

  // Pipeline to the load
  rsf_preg #(
      .WIDTH(StageW)
  ) u_stage_s1 (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({take_ctl | take_ka | take_data, plane, kind_d, take_new ? pick_voq : pkt_voq_q}),
      .q    (stage_s1),
      .err  (err_vec[4])
  );

  assign {valid_s1, plane_s1, kind_s1, voq_s1} = stage_s1;
  assign seq_s1 = crd_voq_next_seq[RSF_SEQ_W*voq_s1+:RSF_SEQ_W];

  rsf_preg #(
      .WIDTH(StageSeqW)
  ) u_stage_s2 (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({stage_s1, seq_s1}),
      .q    (stage_s2),
      .err  (err_vec[5])
  );

  rsf_preg #(
      .WIDTH(StageSeqW)
  ) u_stage_s3 (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (stage_s2),
      .q    (stage_s3),
      .err  (err_vec[6])
  );

  rsf_preg #(
      .WIDTH(StageSeqW)
  ) u_stage_s4 (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (stage_s3),
      .q    (stage_s4),
      .err  (err_vec[7])
  );

  // Pop and sequence use in the slot start cycle
  assign spr_pop_valid = valid_s1 && (kind_s1 == RSF_KIND_CREDIT);
  assign spr_pop_voq = voq_s1;
  assign spr_pop_tag = plane_s1;
  assign spr_sent_valid = spr_pop_valid;
  assign spr_sent_voq = voq_s1;

  // A control cell stays claimed from its decision until the load
  assign ctl_busy = (valid_s1 && (kind_s1 == RSF_KIND_CTRL)) ||
                    (stage_s2[StageSeqW-1] && (stage_s2[StageSeqW-4:StageSeqW-5] == RSF_KIND_CTRL)) ||
                    (stage_s3[StageSeqW-1] && (stage_s3[StageSeqW-4:StageSeqW-5] == RSF_KIND_CTRL)) ||
                    (stage_s4[StageSeqW-1] && (stage_s4[StageSeqW-4:StageSeqW-5] == RSF_KIND_CTRL));

  assign {ld_valid, ld_plane, ld_kind, ld_voq, ld_seq} = stage_s4;

  assign sel_err = |err_vec;

endmodule
