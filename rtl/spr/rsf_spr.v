// Plane links with their transmitters, receivers and plane health. The load
// stage here builds the header and payload of the cell the selector picked
// for a slot. Received cells are checked per plane and leave one per cycle,
// data cells to rob and control cells to crd, each control cell with its
// stamp to rob. Every control cell we send carries our receive, transmit and
// up plane masks, and we send data to a peer only on planes in its receive
// mask. Credit cells also wait until the peer has confirmed our transmit
// mask for the plane. A plane that leaves the active mask while up gets one
// close cell per peer, which the receiver passes to rob alone.
module rsf_spr (
    input  wire         clk,
    input  wire         rst_n,
    output wire [127:0] pl_tx_data,
    output wire [  3:0] pl_tx_valid,
    input  wire [  3:0] pl_tx_credit,
    input  wire [127:0] pl_rx_data,
    input  wire [  3:0] pl_rx_valid,
    output wire [  3:0] pl_rx_credit,
    input  wire         csr_enable,
    input  wire [  3:0] csr_ep_id,
    input  wire [  4:0] csr_ep_count,
    input  wire [ 15:0] csr_peer_en,
    input  wire [  3:0] csr_plane_mask,
    input  wire [  7:0] csr_class_mode,
    input  wire [ 15:0] csr_ka_period,
    input  wire [ 15:0] csr_ka_timeout,
    input  wire [ 47:0] cal_time,
    input  wire [  4:0] cal_phase,
    input  wire [  9:0] cal_slot,
    input  wire         cal_realign,
    input  wire         cal_locked,
    input  wire [ 31:0] cal_entry,
    input  wire [ 63:0] ing_voq_nonempty,
    input  wire [ 63:0] ing_voq_sched,
    input  wire         ing_cell_valid,
    input  wire [  1:0] ing_cell_tag,
    input  wire [511:0] ing_cell_data,
    input  wire         ing_cell_sop,
    input  wire         ing_cell_eop,
    input  wire [  5:0] ing_cell_size,
    input  wire         ing_cell_uncorr,
    output wire         spr_pop_valid,
    output wire [  5:0] spr_pop_voq,
    output wire [  1:0] spr_pop_tag,
    output wire         spr_go_valid,
    output wire [  5:0] spr_go_voq,
    input  wire         crd_go_done,
    input  wire         crd_go_ok,
    input  wire [ 11:0] crd_go_seq,
    input  wire [  5:0] crd_go_len,
    input  wire [ 63:0] crd_voq_elig,
    input  wire [ 63:0] crd_voq_more,
    input  wire         crd_quiet,
    input  wire         crd_peer_upd_valid,
    input  wire [  3:0] crd_peer_upd_peer,
    input  wire [  3:0] crd_peer_upd_rx_mask,
    input  wire [  3:0] crd_peer_upd_tx_mask,
    input  wire         crd_peer_upd_echoed,
    input  wire [  3:0] crd_peer_upd_open,
    input  wire         crd_ctl_valid,
    input  wire [  3:0] crd_ctl_peer,
    input  wire [  3:0] crd_ctl_plane_mask,
    input  wire         crd_ctl_refresh,
    input  wire [495:0] crd_ctl_payload,
    output wire         spr_ctl_ready,
    output wire         spr_rx_valid,
    output wire [  1:0] spr_rx_plane,
    output wire [ 63:0] spr_rx_hdr,
    output wire [511:0] spr_rx_data,
    input  wire         rob_rx_ready,
    output wire         spr_ctl_rx_valid,
    output wire [  3:0] spr_ctl_rx_src,
    output wire [ 11:0] spr_ctl_rx_seq,
    output wire [495:0] spr_ctl_rx_payload,
    output wire         spr_stamp_valid,
    output wire [  3:0] spr_stamp_src,
    output wire [  1:0] spr_stamp_plane,
    output wire [ 23:0] spr_stamp_ts,
    output wire         spr_stamp_close,
    output wire [  3:0] spr_stamp_up_mask,
    output wire [  3:0] spr_plane_up,
    output wire [  3:0] spr_plane_rx_mask,
    output wire [  3:0] spr_plane_active,
    output wire [  3:0] spr_tx_credit_wait,
    output wire [  4:0] spr_drop_evt,
    output wire [  3:0] spr_tx_cell_evt,
    output wire [  3:0] spr_rx_cell_evt,
    output wire         spr_tx_ctl_evt,
    output wire         spr_rx_ctl_evt,
    output wire [  6:0] spr_chk,
    input  wire         sm_kill,
    input  wire         sm_latent,
    input  wire         sm_tv_req
);

  `include "rsf_params.vh"
  `include "rsf_cell.vh"
  `include "rsf_drop.vh"

  localparam integer Planes = RSF_NUM_PLANES;
  localparam integer HdrTopW = RSF_HDR_BITS - RSF_HDR_SEQ_LO;
  localparam integer FlagsW = RSF_HDR_SOP - RSF_HDR_CRC_HI;
  localparam integer KaPadW = RSF_KA_COUNT_LO - RSF_KA_PLANE_HI - 1;
  localparam integer KaHighW = RSF_CTL_BODY_W - RSF_KA_COUNT_HI - 1;
  localparam integer ActionW = 3;
  localparam [FlagsW-1:0] SingleCellFlags = {1'b1, 1'b1, {RSF_SIZE_W{1'b0}}};
  localparam [RSF_CLASS_W-1:0] ClassZero = {RSF_CLASS_W{1'b0}};

  // Receive verdicts
  localparam [ActionW-1:0] ActData = 3'd0;
  localparam [ActionW-1:0] ActCtrl = 3'd1;
  localparam [ActionW-1:0] ActKeepalive = 3'd2;
  localparam [ActionW-1:0] ActHdrCrc = 3'd3;
  localparam [ActionW-1:0] ActCtlCrc = 3'd4;
  localparam [ActionW-1:0] ActMisroute = 3'd5;
  localparam [ActionW-1:0] ActSrcDisabled = 3'd6;

  // Local drop event bits
  localparam integer DropHdrCrc = RSF_DROP_RX_HDR_CRC - RSF_DROP_RX_HDR_CRC;
  localparam integer DropCtlCrc = RSF_DROP_RX_CTL_CRC - RSF_DROP_RX_HDR_CRC;
  localparam integer DropMisroute = RSF_DROP_RX_MISROUTE - RSF_DROP_RX_HDR_CRC;
  localparam integer DropSrcDisabled = RSF_DROP_RX_SRC_DISABLED - RSF_DROP_RX_HDR_CRC;
  localparam integer DropSchedMiss = RSF_DROP_TX_SCHED_MISS - RSF_DROP_RX_HDR_CRC;

  // Plane state
  wire    [              Planes-1:0] plane_up;
  wire    [              Planes-1:0] plane_up_q;
  wire    [              Planes-1:0] plane_active;
  wire    [              Planes-1:0] rx_mask_q;
  wire                               plane_err;
  wire    [              Planes-1:0] link_restart;
  wire    [              Planes-1:0] tx_credit_avail;
  wire    [              Planes-1:0] tx_free;
  wire    [              Planes-1:0] tx_stall;
  wire    [              Planes-1:0] tx_credit_wait;
  wire    [              Planes-1:0] tx_ka_due;
  wire    [    RSF_TMO_W*Planes-1:0] tx_ka_count;
  wire    [              Planes-1:0] tx_err;
  wire    [              Planes-1:0] rx_silent;
  wire    [              Planes-1:0] rx_quiet;
  wire    [              Planes-1:0] rx_err;
  wire    [              Planes-1:0] health_parity_err;
  wire    [              Planes-1:0] health_fsm_err;

  // Selector and load
  wire                               ld_valid;
  wire    [         RSF_PLANE_W-1:0] ld_plane;
  wire    [                     1:0] ld_kind;
  wire    [           RSF_VOQ_W-1:0] ld_voq;
  wire    [           RSF_SEQ_W-1:0] ld_seq;
  wire                               sel_err;
  wire                               ld_data;
  wire                               ld_cell;
  wire                               sched_miss;
  wire                               ld_ctrl;
  wire                               ld_close;
  wire                               ld_close_cell;
  wire                               ld_sched;
  wire                               ld_keepalive;
  wire                               ld_kept;
  wire                               ld_returned;
  wire                               sched_refused;
  wire                               sched_refused_q;
  wire                               refused_err;
  wire                               link_ok;
  wire                               data_ok;
  wire                               data_refused;
  wire                               load_any;
  wire    [              Planes-1:0] load;
  wire    [             HdrTopW-1:0] load_hdr_top;
  wire    [              FlagsW-1:0] load_flags;
  wire    [       RSF_CELL_BITS-1:0] load_payload;
  wire    [      RSF_CTL_BODY_W-1:0] ctl_body;
  wire    [      RSF_CTL_BODY_W-1:0] ka_body;
  wire    [      RSF_CTL_BODY_W-1:0] close_body;
  wire    [      RSF_CTL_BODY_W-1:0] tx_body;
  wire    [           RSF_TMO_W-1:0] ld_ka_count;
  wire    [RSF_NUM_EP*RSF_SEQ_W-1:0] ctl_seq;
  reg     [       RSF_CELL_BITS-1:0] kept_data_q;
  wire    [              FlagsW-1:0] kept_flags_q;
  wire    [              FlagsW-1:0] cell_flags;
  wire                               kept_err;
  wire    [          RSF_NUM_EP-1:0] ctl_seq_err;
  wire    [           RSF_SEQ_W-1:0] ctl_seq_peer;

  // Send time and close cells
  wire    [            RSF_TS_W-1:0] send_time_q;
  wire                               send_time_err;
  wire    [          RSF_NUM_EP-1:0] close_peer_mask;
  wire    [              Planes-1:0] plane_leave;
  wire    [              Planes-1:0] close_any;
  wire    [     RSF_EP_W*Planes-1:0] close_peer;
  wire                               close_err;

  // Peer receive masks and the planes open to credit cells
  wire    [   RSF_NUM_EP*Planes-1:0] peer_rx_mask;
  wire    [          RSF_NUM_EP-1:0] peer_mask_err;
  wire    [   RSF_NUM_EP*Planes-1:0] peer_open;
  reg     [   RSF_NUM_EP*Planes-1:0] peer_open_d;
  wire    [   RSF_NUM_EP*Planes-1:0] peer_credit_mask;
  wire                               peer_open_err;
  integer                            peer_index;

  // Receive heads
  wire    [              Planes-1:0] head_valid;
  wire    [ RSF_HDR_BITS*Planes-1:0] head_hdr;
  wire    [RSF_CELL_BITS*Planes-1:0] head_data;
  wire    [              Planes-1:0] head_frame_ok;
  wire    [              Planes-1:0] head_hdr_ok;
  wire    [              Planes-1:0] head_crc16_ok;
  reg     [      ActionW*Planes-1:0] head_action;
  reg     [              Planes-1:0] head_needs_out;
  wire    [      ActionW*Planes-1:0] head_action_q;
  wire    [              Planes-1:0] head_needs_out_q;
  wire    [              Planes-1:0] head_judged_q;
  wire                               judge_err;
  wire    [              Planes-1:0] head_request;
  wire    [              Planes-1:0] head_grant;
  wire    [         RSF_PLANE_W-1:0] grant_plane;
  wire                               grant_any;
  wire                               arb_err;
  wire    [             ActionW-1:0] grant_action;
  wire    [        RSF_HDR_BITS-1:0] grant_hdr;
  wire    [       RSF_CELL_BITS-1:0] grant_data;
  wire    [              Planes-1:0] ka_valid;
  wire                               granted_any_q;
  wire    [             ActionW-1:0] granted_action_q;
  wire    [              Planes-1:0] granted_q;
  wire                               granted_frame_ok_q;
  wire    [           RSF_TMO_W-1:0] ka_count_q;
  wire                               granted_err;

  // Output stage
  wire                               out_free;
  wire                               out_valid_q;
  wire                               out_valid_d;
  wire                               ctl_valid_q;
  wire                               ctl_valid_d;
  wire                               close_valid_q;
  wire                               close_valid_d;
  wire                               grant_close;
  wire    [         RSF_PLANE_W-1:0] out_plane_q;
  reg     [        RSF_HDR_BITS-1:0] out_hdr_q;
  reg     [       RSF_CELL_BITS-1:0] out_data_q;
  wire                               out_load;
  wire                               out_err;

  // Events
  reg     [       RSF_SPR_NDROP-1:0] drop_d;
  wire    [       RSF_SPR_NDROP-1:0] drop_q;
  wire    [              Planes-1:0] rx_cell_d;
  wire    [              Planes-1:0] rx_cell_q;
  wire    [              Planes-1:0] tx_cell_q;
  wire                               tx_ctl_q;
  wire                               crc_fail_d;
  wire                               crc_fail_q;
  wire                               event_err;

  reg     [                     3:0] hdr_dest;
  reg     [                     3:0] hdr_src;
  reg     [                     1:0] hdr_kind;
  reg     [         RSF_PLANE_W-1:0] ka_plane;
  integer                            p;

  genvar g;

  // The mask fields of crd's payload are replaced by ours, the peer transmit
  // mask is for rob alone, and there is no checked comparator here for the
  // test request.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^{
    cal_time[RSF_TIME_W-1:RSF_TS_W],
    cal_slot,
    crd_ctl_payload[RSF_CTL_RXMASK_HI:RSF_CTL_UPMASK_LO],
    crd_peer_upd_tx_mask,
    sm_tv_req
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // Plane state as seen by the rest of the block. With one state per plane
  // the receive and transmit masks are the same planes.
  rsf_preg #(
      .WIDTH(3 * Planes)
  ) u_plane_state (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({plane_up, plane_up & csr_plane_mask, plane_up & csr_plane_mask}),
      .q    ({plane_up_q, plane_active, rx_mask_q}),
      .err  (plane_err)
  );

  assign spr_plane_up       = plane_up_q;
  assign spr_plane_active   = plane_active;
  assign spr_plane_rx_mask  = rx_mask_q;
  assign spr_tx_credit_wait = tx_credit_wait;

  // Credit and control cells are stamped with the send time. It runs from
  // reset and is never loaded or realigned, so the stamps of one source stay
  // in sending order across every step of the timebase.
  rsf_preg #(
      .WIDTH(RSF_TS_W)
  ) u_send_time (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (send_time_q + 1'b1),
      .q    (send_time_q),
      .err  (send_time_err)
  );

  // Close cells toward every enabled peer
  generate
    for (g = 0; g < RSF_NUM_EP; g = g + 1) begin : g_close_peer
      localparam [RSF_EP_W:0] PeerIdx = g;
      assign close_peer_mask[g] = csr_peer_en[g] && (PeerIdx < csr_ep_count) &&
                                  (PeerIdx[RSF_EP_W-1:0] != csr_ep_id);
    end
  endgenerate

  assign plane_leave = plane_active & plane_up & ~csr_plane_mask;

  rsf_spr_close u_close (
      .clk         (clk),
      .rst_n       (rst_n),
      .sm_latent   (sm_latent),
      .csr_enable  (csr_enable),
      .crd_quiet   (crd_quiet),
      .plane_leave (plane_leave),
      .plane_up    (plane_up_q),
      .plane_active(plane_active),
      .peer_mask   (close_peer_mask),
      .sent_valid  (ld_close_cell && load_any),
      .sent_plane  (ld_plane),
      .sent_peer   (ld_voq[RSF_VOQ_W-1:RSF_CLASS_W]),
      .close_any   (close_any),
      .close_peer  (close_peer),
      .err         (close_err)
  );

  // Slot selection
  rsf_spr_sel u_sel (
      .clk               (clk),
      .rst_n             (rst_n),
      .sm_latent         (sm_latent),
      .sm_kill           (sm_kill),
      .csr_enable        (csr_enable),
      .csr_class_mode    (csr_class_mode),
      .cal_phase         (cal_phase),
      .cal_realign       (cal_realign),
      .cal_locked        (cal_locked),
      .cal_entry         (cal_entry),
      .ing_voq_nonempty  (ing_voq_nonempty),
      .ing_voq_sched     (ing_voq_sched),
      .ing_cell_valid    (ing_cell_valid),
      .ing_cell_eop      (ing_cell_eop),
      .crd_voq_elig      (crd_voq_elig),
      .crd_voq_more      (crd_voq_more),
      .crd_go_done       (crd_go_done),
      .crd_go_ok         (crd_go_ok),
      .crd_go_seq        (crd_go_seq),
      .crd_go_len        (crd_go_len),
      .crd_quiet         (crd_quiet),
      .crd_ctl_valid     (crd_ctl_valid),
      .crd_ctl_peer      (crd_ctl_peer),
      .crd_ctl_plane_mask(crd_ctl_plane_mask),
      .crd_ctl_refresh   (crd_ctl_refresh),
      .plane_active      (plane_active),
      .plane_up          (plane_up_q),
      .close_any         (close_any),
      .close_peer        (close_peer),
      .tx_credit_avail   (tx_credit_avail),
      .tx_free           (tx_free),
      .tx_ka_due         (tx_ka_due),
      .rx_quiet          (rx_quiet),
      .peer_rx_mask      (peer_rx_mask),
      .peer_credit_mask  (peer_credit_mask),
      .data_refused      (data_refused),
      .spr_pop_valid     (spr_pop_valid),
      .spr_pop_voq       (spr_pop_voq),
      .spr_pop_tag       (spr_pop_tag),
      .spr_go_valid      (spr_go_valid),
      .spr_go_voq        (spr_go_voq),
      .ld_valid          (ld_valid),
      .ld_plane          (ld_plane),
      .ld_kind           (ld_kind),
      .ld_close          (ld_close),
      .ld_kept           (ld_kept),
      .ld_voq            (ld_voq),
      .ld_seq            (ld_seq),
      .sched_miss        (sched_miss),
      .sel_err           (sel_err)
  );

  // Load stage, three cycles after the slot start
  assign ld_data = ld_valid && (ld_kind == RSF_KIND_CREDIT);
  assign ld_cell = ld_data || (ld_valid && (ld_kind == RSF_KIND_SCHED));
  assign ld_sched = ld_valid && (ld_kind == RSF_KIND_SCHED);
  assign ld_ctrl = ld_valid && (ld_kind == RSF_KIND_CTRL) && !ld_close;
  assign ld_close_cell = ld_valid && (ld_kind == RSF_KIND_CTRL) && ld_close;
  assign ld_keepalive = ld_valid && (ld_kind == RSF_KIND_KEEPALIVE);

  // An uncorrectable cell is not sent and its slot stays empty, but its
  // sequence number was used at the pop. A link restart between the decision
  // and the load clears the plane's credit, and then nothing is loaded. A
  // credit cell refused that way, or because its plane is already down, goes
  // back to the selector with its payload kept here. A refused scheduled cell
  // is dropped and its slot counted as missed, a refused control cell stays
  // with crd, and a refused keepalive stays due.
  assign ld_returned = ing_cell_valid && !ing_cell_uncorr && (ing_cell_tag == ld_plane);
  assign link_ok = tx_credit_avail[ld_plane] && !link_restart[ld_plane];
  assign data_ok = link_ok && plane_up[ld_plane];
  assign data_refused = csr_enable && ld_data && (ld_kept || ld_returned) && !data_ok;
  assign load_any = csr_enable && link_ok &&
                    (ld_ctrl || ld_close_cell || ld_keepalive || (ld_sched && ld_returned) ||
                     (ld_data && data_ok && (ld_kept || ld_returned)));
  assign sched_refused = csr_enable && ld_sched && ld_returned && !link_ok;

  // The load of one plane shares its cycle with the decision of the next,
  // so the refusal is counted a cycle later, where no slot is decided.
  rsf_preg #(
      .WIDTH(1)
  ) u_sched_refused (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (sched_refused),
      .q    (sched_refused_q),
      .err  (refused_err)
  );

  // Kept credit cell. The payload is not parity protected, like the other
  // cell registers of the unit.
  always @(posedge clk) begin
    if (data_refused && !ld_kept) begin
      kept_data_q <= ing_cell_data;
    end
  end

  rsf_preg #(
      .WIDTH(FlagsW)
  ) u_kept_flags (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (data_refused && !ld_kept),
      .d    ({ing_cell_sop, ing_cell_eop, ing_cell_size}),
      .q    (kept_flags_q),
      .err  (kept_err)
  );

  assign cell_flags = ld_kept ? kept_flags_q : {ing_cell_sop, ing_cell_eop, ing_cell_size};

  generate
    for (g = 0; g < Planes; g = g + 1) begin : g_load
      assign load[g] = load_any && (ld_plane == g);
    end
  endgenerate

  assign ctl_seq_peer = ctl_seq[RSF_SEQ_W*crd_ctl_peer+:RSF_SEQ_W];
  assign ld_ka_count = tx_ka_count[RSF_TMO_W*ld_plane+:RSF_TMO_W];

  // Control, close and keepalive bodies, the transmitter adds the CRC-16
  assign ctl_body = {
    crd_ctl_payload[RSF_CTL_BODY_W-1:RSF_CTL_RXMASK_HI+1],
    rx_mask_q,
    plane_active,
    1'b0,
    plane_up_q,
    crd_ctl_payload[RSF_CTL_UPMASK_LO-1:0]
  };
  assign close_body = {
    {(RSF_CTL_BODY_W - RSF_CTL_RXMASK_HI - 1) {1'b0}},
    rx_mask_q,
    plane_active,
    1'b1,
    plane_up_q,
    {RSF_CTL_UPMASK_LO{1'b0}}
  };
  assign ka_body = {{KaHighW{1'b0}}, ld_ka_count, {KaPadW{1'b0}}, ld_plane};
  assign tx_body = ld_ctrl ? ctl_body : ld_close_cell ? close_body : ka_body;

  assign load_payload = !ld_cell ? {{(RSF_CELL_BITS - RSF_CTL_BODY_W) {1'b0}}, tx_body} :
                        ld_kept ? kept_data_q : ing_cell_data;

  assign load_hdr_top = ld_ctrl ? {crd_ctl_peer, csr_ep_id, ClassZero, RSF_KIND_CTRL, ctl_seq_peer} :
                        ld_close_cell ? {ld_voq[RSF_VOQ_W-1:RSF_CLASS_W], csr_ep_id, ClassZero, RSF_KIND_CTRL,
                                         {RSF_SEQ_W{1'b0}}} :
                        ld_keepalive ? {csr_ep_id, csr_ep_id, ClassZero, RSF_KIND_KEEPALIVE, {RSF_SEQ_W{1'b0}}} :
                        {ld_voq[RSF_VOQ_W-1:RSF_CLASS_W], csr_ep_id, ld_voq[RSF_CLASS_W-1:0],
                         ld_kind, ld_seq};

  assign load_flags = ld_cell ? cell_flags : SingleCellFlags;

  assign spr_ctl_ready = ld_ctrl && load_any;

  // Control sequence per peer
  generate
    for (g = 0; g < RSF_NUM_EP; g = g + 1) begin : g_ctl_seq
      rsf_preg #(
          .WIDTH(RSF_SEQ_W)
      ) u_ctl_seq (
          .clk  (clk),
          .rst_n(rst_n),
          .lat  (sm_latent),
          .en   (ld_ctrl && load_any && (crd_ctl_peer == g)),
          .d    (ctl_seq[RSF_SEQ_W*g+:RSF_SEQ_W] + 1'b1),
          .q    (ctl_seq[RSF_SEQ_W*g+:RSF_SEQ_W]),
          .err  (ctl_seq_err[g])
      );
    end
  endgenerate

  // Planes
  generate
    for (g = 0; g < Planes; g = g + 1) begin : g_plane
      rsf_spr_tx u_tx (
          .clk            (clk),
          .rst_n          (rst_n),
          .sm_latent      (sm_latent),
          .sm_kill        (sm_kill),
          .csr_enable     (csr_enable),
          .csr_ka_period  (csr_ka_period),
          .csr_ka_timeout (csr_ka_timeout),
          .cal_stamp      (cal_time[RSF_TS_W-1:0]),
          .send_stamp     (send_time_q),
          .pl_tx_credit   (pl_tx_credit[g]),
          .link_restart   (link_restart[g]),
          .load           (load[g]),
          .load_keepalive (ld_keepalive),
          .load_crc16     (!ld_cell),
          .load_timebase  (ld_sched || ld_keepalive),
          .load_hdr_top   (load_hdr_top),
          .load_flags     (load_flags),
          .load_payload   (load_payload),
          .pl_tx_data     (pl_tx_data[RSF_LINK_W*g+:RSF_LINK_W]),
          .pl_tx_valid    (pl_tx_valid[g]),
          .tx_credit_avail(tx_credit_avail[g]),
          .tx_free        (tx_free[g]),
          .tx_stall       (tx_stall[g]),
          .tx_credit_wait (tx_credit_wait[g]),
          .tx_ka_due      (tx_ka_due[g]),
          .tx_ka_count    (tx_ka_count[RSF_TMO_W*g+:RSF_TMO_W]),
          .tx_err         (tx_err[g])
      );

      rsf_spr_rx u_rx (
          .clk           (clk),
          .rst_n         (rst_n),
          .sm_latent     (sm_latent),
          .csr_enable    (csr_enable),
          .csr_ka_period (csr_ka_period),
          .csr_ka_timeout(csr_ka_timeout),
          .pl_rx_data    (pl_rx_data[RSF_LINK_W*g+:RSF_LINK_W]),
          .pl_rx_valid   (pl_rx_valid[g]),
          .pl_rx_credit  (pl_rx_credit[g]),
          .plane_down    (!plane_up[g]),
          .link_restart  (link_restart[g]),
          .ka_due        (tx_ka_due[g]),
          .ka_sent       (load[g] && ld_keepalive),
          .head_pop      (head_grant[g]),
          .head_valid    (head_valid[g]),
          .head_hdr      (head_hdr[RSF_HDR_BITS*g+:RSF_HDR_BITS]),
          .head_data     (head_data[RSF_CELL_BITS*g+:RSF_CELL_BITS]),
          .head_frame_ok (head_frame_ok[g]),
          .head_hdr_ok   (head_hdr_ok[g]),
          .head_crc16_ok (head_crc16_ok[g]),
          .rx_quiet      (rx_quiet[g]),
          .rx_silent     (rx_silent[g]),
          .rx_err        (rx_err[g])
      );

      rsf_spr_health u_health (
          .clk         (clk),
          .rst_n       (rst_n),
          .sm_latent   (sm_latent),
          .csr_enable  (csr_enable),
          .rx_silent   (rx_silent[g]),
          .tx_stall    (tx_stall[g]),
          .ka_valid    (ka_valid[g]),
          .ka_count    (ka_count_q),
          .plane_up    (plane_up[g]),
          .link_restart(link_restart[g]),
          .parity_err  (health_parity_err[g]),
          .fsm_err     (health_fsm_err[g])
      );
    end
  endgenerate

  // Receive verdict per plane head
  always @* begin
    head_action    = {ActionW * Planes{1'b0}};
    head_needs_out = {Planes{1'b0}};
    hdr_dest       = 4'd0;
    hdr_src        = 4'd0;
    hdr_kind       = 2'd0;
    ka_plane       = 2'd0;
    for (p = 0; p < Planes; p = p + 1) begin
      hdr_dest = head_hdr[RSF_HDR_BITS*p+RSF_HDR_DST_LO+:RSF_EP_W];
      hdr_src  = head_hdr[RSF_HDR_BITS*p+RSF_HDR_SRC_LO+:RSF_EP_W];
      hdr_kind = head_hdr[RSF_HDR_BITS*p+RSF_HDR_KIND_LO+:2];
      ka_plane = head_data[RSF_CELL_BITS*p+RSF_KA_PLANE_LO+:RSF_PLANE_W];
      if (!head_frame_ok[p] || !head_hdr_ok[p]) begin
        head_action[ActionW*p+:ActionW] = ActHdrCrc;
      end else if (((hdr_kind == RSF_KIND_KEEPALIVE) || (hdr_kind == RSF_KIND_CTRL)) &&
                   !head_crc16_ok[p]) begin
        head_action[ActionW*p+:ActionW] = ActCtlCrc;
      end else if (hdr_dest != csr_ep_id) begin
        head_action[ActionW*p+:ActionW] = ActMisroute;
      end else if (hdr_kind == RSF_KIND_KEEPALIVE) begin
        if ((hdr_src != csr_ep_id) || (ka_plane != p[RSF_PLANE_W-1:0])) begin
          head_action[ActionW*p+:ActionW] = ActMisroute;
        end else begin
          head_action[ActionW*p+:ActionW] = ActKeepalive;
        end
      end else if (({1'b0, hdr_src} >= csr_ep_count) || !csr_peer_en[hdr_src]) begin
        head_action[ActionW*p+:ActionW] = ActSrcDisabled;
      end else if (hdr_kind == RSF_KIND_CTRL) begin
        head_action[ActionW*p+:ActionW] = ActCtrl;
        head_needs_out[p]               = 1'b1;
      end else begin
        head_action[ActionW*p+:ActionW] = ActData;
        head_needs_out[p]               = 1'b1;
      end
    end
  end

  // One head leaves per cycle
  assign out_free = !out_valid_q || rob_rx_ready;
  // The verdicts are registered, so a head cell waits one cycle before it
  // can be granted, and the wide output multiplexer starts from flops
  rsf_preg #(
      .WIDTH((ActionW + 2) * Planes)
  ) u_judge (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({head_action, head_needs_out, head_valid & ~head_grant}),
      .q    ({head_action_q, head_needs_out_q, head_judged_q}),
      .err  (judge_err)
  );

  assign head_request = head_valid & head_judged_q & (~head_needs_out_q | {Planes{out_free}}) &
                        {Planes{csr_enable}};

  rsf_rr_arb #(
      .N    (Planes),
      .IDX_W(RSF_PLANE_W)
  ) u_rx_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .lat      (sm_latent),
      .req      (head_request),
      .advance  (1'b1),
      .grant    (head_grant),
      .grant_idx(grant_plane),
      .any      (grant_any),
      .err      (arb_err)
  );

  assign grant_action  = head_action_q[ActionW*grant_plane+:ActionW];
  assign grant_hdr     = head_hdr[RSF_HDR_BITS*grant_plane+:RSF_HDR_BITS];
  assign grant_data    = head_data[RSF_CELL_BITS*grant_plane+:RSF_CELL_BITS];

  // Output stage toward rob and crd
  // The output registers take the granted head whenever the stage is free,
  // which keeps the arbiter off their enable. The valid flags say what counts.
  assign out_load      = out_free;
  assign out_valid_d   = (grant_any && (grant_action == ActData)) || (out_valid_q && !rob_rx_ready);
  assign grant_close   = grant_data[RSF_CTL_CLOSE];
  assign ctl_valid_d   = grant_any && (grant_action == ActCtrl) && !grant_close;
  assign close_valid_d = grant_any && (grant_action == ActCtrl) && grant_close;

  rsf_preg #(
      .WIDTH(3 + RSF_PLANE_W)
  ) u_out_ctrl (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({out_valid_d, ctl_valid_d, close_valid_d, out_load ? grant_plane : out_plane_q}),
      .q    ({out_valid_q, ctl_valid_q, close_valid_q, out_plane_q}),
      .err  (out_err)
  );

  always @(posedge clk) begin
    if (out_load) begin
      out_hdr_q  <= grant_hdr;
      out_data_q <= grant_data;
    end
  end

  assign spr_rx_valid       = out_valid_q;
  assign spr_rx_plane       = out_plane_q;
  assign spr_rx_hdr         = out_hdr_q;
  assign spr_rx_data        = out_data_q;
  assign spr_ctl_rx_valid   = ctl_valid_q;
  assign spr_ctl_rx_src     = out_hdr_q[RSF_HDR_SRC_HI:RSF_HDR_SRC_LO];
  assign spr_ctl_rx_seq     = out_hdr_q[RSF_HDR_SEQ_HI:RSF_HDR_SEQ_LO];
  assign spr_ctl_rx_payload = out_data_q[RSF_CTL_BODY_W-1:0];

  // A control cell only leaves once the data cell ahead of it has been
  // accepted by rob, so its stamp keeps the plane's order. A close cell
  // goes to rob alone.
  assign spr_stamp_valid    = ctl_valid_q | close_valid_q;
  assign spr_stamp_close    = close_valid_q;
  assign spr_stamp_up_mask  = out_data_q[RSF_CTL_UPMASK_LO+:Planes];
  assign spr_stamp_src      = out_hdr_q[RSF_HDR_SRC_HI:RSF_HDR_SRC_LO];
  assign spr_stamp_plane    = out_plane_q;
  assign spr_stamp_ts       = out_hdr_q[RSF_HDR_TS_HI:RSF_HDR_TS_LO];

  // Receive plane masks of our peers, all planes until told otherwise
  generate
    for (g = 0; g < RSF_NUM_EP; g = g + 1) begin : g_peer_mask
      rsf_preg #(
          .WIDTH      (Planes),
          .RESET_VALUE({Planes{1'b1}})
      ) u_peer_mask (
          .clk  (clk),
          .rst_n(rst_n),
          .lat  (sm_latent),
          .en   (crd_peer_upd_valid && (crd_peer_upd_peer == g)),
          .d    (crd_peer_upd_rx_mask),
          .q    (peer_rx_mask[Planes*g+:Planes]),
          .err  (peer_mask_err[g])
      );
    end
  endgenerate

  // A plane opens to a peer's credit cells once rsf_crd reports that the
  // peer counts it in our transmit mask, and closes when it leaves the
  // active mask. Before that, the peer's loss rule would not wait for a
  // credit cell sitting on the plane.
  always @* begin
    peer_open_d = peer_open;
    for (peer_index = 0; peer_index < RSF_NUM_EP; peer_index = peer_index + 1) begin
      if (crd_peer_upd_valid && crd_peer_upd_echoed && (crd_peer_upd_peer == peer_index[3:0])) begin
        peer_open_d[Planes*peer_index+:Planes] = crd_peer_upd_open;
      end
      peer_open_d[Planes*peer_index+:Planes] = peer_open_d[Planes*peer_index+:Planes] & plane_active;
    end
  end

  rsf_preg #(
      .WIDTH(RSF_NUM_EP * Planes)
  ) u_peer_open (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (peer_open_d),
      .q    (peer_open),
      .err  (peer_open_err)
  );

  assign peer_credit_mask = peer_rx_mask & peer_open;

  // Each grant is recorded for a cycle, so the events and the keepalive
  // check start from flops instead of from the arbiter. The keepalive count
  // is zeroed without a grant because the idle head data is unknown and
  // would load X into the parity.
  rsf_preg #(
      .WIDTH(1 + ActionW + Planes + 1 + RSF_TMO_W)
  ) u_granted (
      .clk(clk),
      .rst_n(rst_n),
      .lat(sm_latent),
      .en(1'b1),
      .d({
        grant_any,
        grant_action,
        head_grant,
        head_frame_ok[grant_plane],
        grant_data[RSF_KA_COUNT_HI:RSF_KA_COUNT_LO] & {RSF_TMO_W{grant_any}}
      }),
      .q({granted_any_q, granted_action_q, granted_q, granted_frame_ok_q, ka_count_q}),
      .err(granted_err)
  );

  assign ka_valid = (granted_action_q == ActKeepalive) ? granted_q : {Planes{1'b0}};

  // Drop and traffic events
  always @* begin
    drop_d = {RSF_SPR_NDROP{1'b0}};
    if (granted_any_q) begin
      drop_d[DropHdrCrc]      = (granted_action_q == ActHdrCrc);
      drop_d[DropCtlCrc]      = (granted_action_q == ActCtlCrc);
      drop_d[DropMisroute]    = (granted_action_q == ActMisroute);
      drop_d[DropSrcDisabled] = (granted_action_q == ActSrcDisabled);
    end
    drop_d[DropSchedMiss] = sched_miss || sched_refused_q;
  end

  assign rx_cell_d = (granted_action_q == ActData) ? granted_q : {Planes{1'b0}};
  assign crc_fail_d = granted_any_q && ((granted_action_q == ActCtlCrc) ||
                                        ((granted_action_q == ActHdrCrc) && granted_frame_ok_q));

  rsf_preg #(
      .WIDTH(RSF_SPR_NDROP + 2 * Planes + 2)
  ) u_events (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({drop_d, rx_cell_d, crc_fail_d, ld_cell ? load : {Planes{1'b0}}, ld_ctrl && load_any}),
      .q    ({drop_q, rx_cell_q, crc_fail_q, tx_cell_q, tx_ctl_q}),
      .err  (event_err)
  );

  assign spr_drop_evt = drop_q;
  assign spr_rx_cell_evt = rx_cell_q;
  assign spr_tx_cell_evt = tx_cell_q;
  assign spr_tx_ctl_evt = tx_ctl_q;
  assign spr_rx_ctl_evt = ctl_valid_q;

  // Checkers
  assign spr_chk[RSF_CHK_PARITY] = sel_err | arb_err | out_err | event_err | plane_err | judge_err |
                                   granted_err | (|tx_err) |
                                   (|rx_err) | (|health_parity_err) | (|ctl_seq_err) |
                                   (|peer_mask_err) | peer_open_err | send_time_err | close_err |
                                   kept_err | refused_err;
  assign spr_chk[RSF_CHK_FSM] = |health_fsm_err;
  assign spr_chk[RSF_CHK_TVEC] = 1'b0;
  assign spr_chk[RSF_CHK_RELCMP] = 1'b0;
  assign spr_chk[RSF_CHK_ECC1] = 1'b0;
  assign spr_chk[RSF_CHK_ECC2] = 1'b0;
  assign spr_chk[RSF_CHK_CRC] = crc_fail_q;

endmodule
