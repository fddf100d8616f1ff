// Ralstonite-FAB fabric access endpoint, top level

module rsf_top (
    input wire clk,
    input wire rst_n,

    // Host ingress
    input  wire [127:0] s_axis_tdata,
    input  wire [ 15:0] s_axis_tkeep,
    input  wire         s_axis_tlast,
    input  wire [  3:0] s_axis_tdest,
    input  wire [  1:0] s_axis_tuser,
    input  wire         s_axis_tvalid,
    output wire         s_axis_tready,

    // Host egress
    output wire [127:0] m_axis_tdata,
    output wire [ 15:0] m_axis_tkeep,
    output wire         m_axis_tlast,
    output wire [  3:0] m_axis_tid,
    output wire [  1:0] m_axis_tdest,
    output wire [  2:0] m_axis_tuser,
    output wire         m_axis_tvalid,
    input  wire         m_axis_tready,

    // Plane links, plane p on bits [32p+31:32p] and bit p
    output wire [127:0] pl_tx_data,
    output wire [  3:0] pl_tx_valid,
    input  wire [  3:0] pl_tx_credit,
    input  wire [127:0] pl_rx_data,
    input  wire [  3:0] pl_rx_valid,
    output wire [  3:0] pl_rx_credit,

    // Timing
    input wire sf_pulse,

    // APB4 registers
    input  wire [15:0] paddr,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,

    // Safety
    input  wire latent_fault,
    output wire fault,
    output wire irq
);

  `include "rsf_params.vh"
  `include "rsf_cell.vh"
  `include "rsf_drop.vh"
  `include "rsf_regs.vh"

  // Reset
  wire                                      core_rst_n;

  // Configuration from rsf_csr
  wire                                      csr_enable;
  wire                                      csr_fail_silent;
  wire [                      RSF_EP_W-1:0] csr_ep_id;
  wire [                RSF_NUM_PLANES-1:0] csr_plane_mask;
  wire [                   RSF_EPCNT_W-1:0] csr_ep_count;
  wire [    RSF_NUM_CLASSES*RSF_MODE_W-1:0] csr_class_mode;
  wire [                       RSF_D_W-1:0] csr_delay;
  wire [                    RSF_NUM_EP-1:0] csr_peer_en;
  wire [                     RSF_TMO_W-1:0] csr_ka_period;
  wire [                     RSF_TMO_W-1:0] csr_ka_timeout;
  wire [                     RSF_TMO_W-1:0] csr_refresh;
  wire [                     RSF_TMO_W-1:0] csr_quiet;
  wire [                     RSF_TMO_W-1:0] csr_gap_timeout;
  wire [                     RSF_TMO_W-1:0] csr_sched_timeout;
  wire [                    RSF_PART_W-1:0] csr_sched_part;
  wire [ RSF_NUM_CLASSES*RSF_QUANTUM_W-1:0] csr_quantum;
  wire [                     RSF_TMO_W-1:0] csr_drain_rate;
  wire [                 RSF_VOQ_CNT_W-1:0] csr_voq_cap;
  wire [                     RSF_TMO_W-1:0] csr_tv_period;
  wire [                    RSF_TIME_W-1:0] csr_tb_load;
  wire                                      csr_tb_arm;
  wire                                      csr_cal_wr_valid;
  wire [                    RSF_CAL_AW-2:0] csr_cal_addr;
  wire [               RSF_CAL_ENTRY_W-1:0] csr_cal_wr_data;
  wire                                      csr_cal_rd_valid;
  wire                                      csr_cal_swap_arm;
  wire [                     RSF_CHK_W-1:0] csr_chk;

  // Timebase and calendar from rsf_cal
  wire [                    RSF_TIME_W-1:0] cal_time;
  wire [                   RSF_PHASE_W-1:0] cal_phase;
  wire [                    RSF_SLOT_W-1:0] cal_slot;
  wire                                      cal_sf_start;
  wire                                      cal_realign;
  wire                                      cal_locked;
  wire                                      cal_tb_loaded;
  wire                                      cal_swapped;
  wire                                      cal_bank;
  wire                                      cal_pulse_offgrid;
  wire                                      cal_pulse_missing;
  wire [RSF_NUM_PLANES*RSF_CAL_ENTRY_W-1:0] cal_entry;
  wire                                      cal_rd_ready;
  wire [               RSF_CAL_ENTRY_W-1:0] cal_rd_data;
  wire [                     RSF_CHK_W-1:0] cal_chk;

  // Ingress
  wire                                      ing_voq_upd_valid;
  wire [                     RSF_VOQ_W-1:0] ing_voq_upd_voq;
  wire [                 RSF_VOQ_CNT_W-1:0] ing_voq_upd_cells;
  wire [                    RSF_SIZE_W-1:0] ing_voq_upd_head_len;
  wire                                      ing_voq_upd_head_sched;
  wire                                      ing_voq_upd_head_new;
  wire [                    RSF_SIZE_W-1:0] ing_voq_upd_next_len;
  wire                                      ing_voq_upd_flush_sop;
  wire [                   RSF_NUM_VOQ-1:0] ing_voq_nonempty;
  wire [                   RSF_NUM_VOQ-1:0] ing_voq_sched;
  wire                                      ing_cell_valid;
  wire [                   RSF_PLANE_W-1:0] ing_cell_tag;
  wire [                 RSF_CELL_BITS-1:0] ing_cell_data;
  wire                                      ing_cell_sop;
  wire                                      ing_cell_eop;
  wire [                    RSF_SIZE_W-1:0] ing_cell_size;
  wire                                      ing_cell_uncorr;
  wire [                 RSF_ING_NDROP-1:0] ing_drop_evt;
  wire                                      ing_pkt_in_evt;
  wire                                      ing_ecc_corr_evt;
  wire [                     RSF_CHK_W-1:0] ing_chk;

  // Plane links
  wire                                      spr_pop_valid;
  wire [                     RSF_VOQ_W-1:0] spr_pop_voq;
  wire [                   RSF_PLANE_W-1:0] spr_pop_tag;
  wire                                      spr_go_valid;
  wire [                     RSF_VOQ_W-1:0] spr_go_voq;
  wire                                      spr_ctl_ready;
  wire                                      spr_rx_valid;
  wire [                   RSF_PLANE_W-1:0] spr_rx_plane;
  wire [                  RSF_HDR_BITS-1:0] spr_rx_hdr;
  wire [                 RSF_CELL_BITS-1:0] spr_rx_data;
  wire                                      spr_ctl_rx_valid;
  wire [                      RSF_EP_W-1:0] spr_ctl_rx_src;
  wire [                     RSF_SEQ_W-1:0] spr_ctl_rx_seq;
  wire [                RSF_CTL_BODY_W-1:0] spr_ctl_rx_payload;
  wire                                      spr_stamp_valid;
  wire [                      RSF_EP_W-1:0] spr_stamp_src;
  wire [                   RSF_PLANE_W-1:0] spr_stamp_plane;
  wire [                      RSF_TS_W-1:0] spr_stamp_ts;
  wire                                      spr_stamp_close;
  wire [                RSF_NUM_PLANES-1:0] spr_stamp_up_mask;
  wire [                RSF_NUM_PLANES-1:0] spr_plane_up;
  wire [                RSF_NUM_PLANES-1:0] spr_plane_rx_mask;
  wire [                RSF_NUM_PLANES-1:0] spr_plane_active;
  wire [                RSF_NUM_PLANES-1:0] spr_tx_credit_wait;
  wire [                 RSF_SPR_NDROP-1:0] spr_drop_evt;
  wire [                RSF_NUM_PLANES-1:0] spr_tx_cell_evt;
  wire [                RSF_NUM_PLANES-1:0] spr_rx_cell_evt;
  wire                                      spr_tx_ctl_evt;
  wire                                      spr_rx_ctl_evt;
  wire [                     RSF_CHK_W-1:0] spr_chk;

  // Credit protocol
  wire                                      crd_go_done;
  wire                                      crd_go_ok;
  wire [                     RSF_SEQ_W-1:0] crd_go_seq;
  wire [                    RSF_SIZE_W-1:0] crd_go_len;
  wire [                   RSF_NUM_VOQ-1:0] crd_voq_elig;
  wire [                   RSF_NUM_VOQ-1:0] crd_voq_more;
  wire [                   RSF_NUM_VOQ-1:0] crd_voq_flush_wait;
  wire                                      crd_upd_ready;
  wire                                      crd_quiet;
  wire                                      crd_ctl_valid;
  wire [                      RSF_EP_W-1:0] crd_ctl_peer;
  wire [                RSF_NUM_PLANES-1:0] crd_ctl_plane_mask;
  wire                                      crd_ctl_refresh;
  wire [                RSF_CTL_BODY_W-1:0] crd_ctl_payload;
  wire                                      crd_peer_upd_valid;
  wire [                      RSF_EP_W-1:0] crd_peer_upd_peer;
  wire [                RSF_NUM_PLANES-1:0] crd_peer_upd_rx_mask;
  wire [                RSF_NUM_PLANES-1:0] crd_peer_upd_tx_mask;
  wire                                      crd_peer_upd_restart;
  wire                                      crd_peer_upd_echoed;
  wire [                RSF_NUM_PLANES-1:0] crd_peer_upd_open;
  wire [                    RSF_NUM_EP-1:0] crd_peer_lost;
  wire                                      crd_win_upd_valid;
  wire [                     RSF_WIN_W-1:0] crd_win_upd_win;
  wire [                     RSF_SEQ_W-1:0] crd_win_upd_limit;
  wire [                     RSF_SEQ_W-1:0] crd_win_upd_src_next;
  wire                                      crd_win_upd_synced;
  wire                                      crd_sync_valid;
  wire [                     RSF_WIN_W-1:0] crd_sync_win;
  wire [                     RSF_SEQ_W-1:0] crd_sync_seq;
  wire [                   RSF_EPOCH_W-1:0] crd_sync_epoch;
  wire [                 RSF_CRD_NDROP-1:0] crd_drop_evt;
  wire                                      crd_resync_evt;
  wire                                      crd_peer_restart_evt;
  wire [                     RSF_CHK_W-1:0] crd_chk;

  // Resequencer
  wire                                      rob_rx_ready;
  wire                                      rob_sync_ack_valid;
  wire [                     RSF_WIN_W-1:0] rob_sync_ack_win;
  wire                                      rob_free_valid;
  wire [                     RSF_WIN_W-1:0] rob_free_win;
  wire [                     RSF_SEQ_W-1:0] rob_free_seq;
  wire [                   RSF_EPOCH_W-1:0] rob_free_epoch;
  wire [                    RSF_HELD_W-1:0] rob_drain_cells;
  wire                                      rob_rel_valid;
  wire [                     RSF_WIN_W-1:0] rob_rel_win;
  wire [                    RSF_ROB_AW-1:0] rob_rel_addr;
  wire                                      rob_rel_sop;
  wire                                      rob_rel_eop;
  wire [                    RSF_SIZE_W-1:0] rob_rel_size;
  wire                                      rob_rel_null;
  wire                                      rob_rel_flush;
  wire [                   RSF_EPOCH_W-1:0] rob_rel_epoch;
  wire                                      rob_sched_valid;
  wire [                      RSF_EP_W-1:0] rob_sched_src;
  wire [                   RSF_CLASS_W-1:0] rob_sched_class;
  wire [                     RSF_SEQ_W-1:0] rob_sched_seq;
  wire                                      rob_sched_sop;
  wire                                      rob_sched_eop;
  wire [                    RSF_SIZE_W-1:0] rob_sched_size;
  wire                                      rob_sched_uncorr;
  wire [                 RSF_CELL_BITS-1:0] rob_sched_data;
  wire                                      rob_rd_ready;
  wire                                      rob_rd_valid;
  wire [                 RSF_CELL_BITS-1:0] rob_rd_data;
  wire                                      rob_rd_uncorr;
  wire [                 RSF_ROB_NDROP-1:0] rob_drop_evt;
  wire [                 RSF_ROB_NDROP-1:0] rob_drop_twice;
  wire                                      rob_ecc_corr_evt;
  wire [                     RSF_CHK_W-1:0] rob_chk;

  // Reassembly
  wire                                      rsm_rel_ready;
  wire                                      rsm_rd_valid;
  wire [                    RSF_ROB_AW-1:0] rsm_rd_addr;
  wire                                      rsm_free_valid;
  wire [                    RSF_ROB_AW-1:0] rsm_free_addr;
  wire [                     RSF_WIN_W-1:0] rsm_free_win;
  wire [                   RSF_EPOCH_W-1:0] rsm_free_epoch;
  wire [                 RSF_RSM_NDROP-1:0] rsm_drop_evt;
  wire                                      rsm_pkt_out_evt;
  wire [                     RSF_CHK_W-1:0] rsm_chk;

  // Safety monitor
  wire                                      sm_latent;
  wire                                      sm_tv_req;
  wire                                      sm_kill;
  wire [       RSF_NUM_UNITS*RSF_CHK_W-1:0] sm_fault_status;

  wire [                 RSF_NUM_DROPS-1:0] drop_evt;
  wire [                 RSF_NUM_DROPS-1:0] drop_twice;

  assign drop_evt = {rsm_drop_evt, rob_drop_evt, crd_drop_evt, spr_drop_evt, ing_drop_evt};
  assign drop_twice = {
    {RSF_RSM_NDROP{1'b0}}, rob_drop_twice, {(RSF_CRD_NDROP + RSF_SPR_NDROP + RSF_ING_NDROP) {1'b0}}
  };

  rsf_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(core_rst_n)
  );

  rsf_ing u_ing (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .s_axis_tdata          (s_axis_tdata),
      .s_axis_tkeep          (s_axis_tkeep),
      .s_axis_tlast          (s_axis_tlast),
      .s_axis_tdest          (s_axis_tdest),
      .s_axis_tuser          (s_axis_tuser),
      .s_axis_tvalid         (s_axis_tvalid),
      .s_axis_tready         (s_axis_tready),
      .csr_enable            (csr_enable),
      .csr_ep_id             (csr_ep_id),
      .csr_ep_count          (csr_ep_count),
      .csr_peer_en           (csr_peer_en),
      .csr_class_mode        (csr_class_mode),
      .csr_voq_cap           (csr_voq_cap),
      .cal_locked            (cal_locked),
      .crd_peer_lost         (crd_peer_lost),
      .crd_upd_ready         (crd_upd_ready),
      .crd_voq_flush_wait    (crd_voq_flush_wait),
      .spr_go_valid          (spr_go_valid),
      .spr_go_voq            (spr_go_voq),
      .crd_go_done           (crd_go_done),
      .crd_go_ok             (crd_go_ok),
      .spr_pop_valid         (spr_pop_valid),
      .spr_pop_voq           (spr_pop_voq),
      .spr_pop_tag           (spr_pop_tag),
      .ing_voq_upd_valid     (ing_voq_upd_valid),
      .ing_voq_upd_voq       (ing_voq_upd_voq),
      .ing_voq_upd_cells     (ing_voq_upd_cells),
      .ing_voq_upd_head_len  (ing_voq_upd_head_len),
      .ing_voq_upd_head_sched(ing_voq_upd_head_sched),
      .ing_voq_upd_head_new  (ing_voq_upd_head_new),
      .ing_voq_upd_next_len  (ing_voq_upd_next_len),
      .ing_voq_upd_flush_sop (ing_voq_upd_flush_sop),
      .ing_voq_nonempty      (ing_voq_nonempty),
      .ing_voq_sched         (ing_voq_sched),
      .ing_cell_valid        (ing_cell_valid),
      .ing_cell_tag          (ing_cell_tag),
      .ing_cell_data         (ing_cell_data),
      .ing_cell_sop          (ing_cell_sop),
      .ing_cell_eop          (ing_cell_eop),
      .ing_cell_size         (ing_cell_size),
      .ing_cell_uncorr       (ing_cell_uncorr),
      .ing_drop_evt          (ing_drop_evt),
      .ing_pkt_in_evt        (ing_pkt_in_evt),
      .ing_ecc_corr_evt      (ing_ecc_corr_evt),
      .ing_chk               (ing_chk),
      .sm_kill               (sm_kill),
      .sm_latent             (sm_latent),
      .sm_tv_req             (sm_tv_req)
  );

  rsf_spr u_spr (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .pl_tx_data          (pl_tx_data),
      .pl_tx_valid         (pl_tx_valid),
      .pl_tx_credit        (pl_tx_credit),
      .pl_rx_data          (pl_rx_data),
      .pl_rx_valid         (pl_rx_valid),
      .pl_rx_credit        (pl_rx_credit),
      .csr_enable          (csr_enable),
      .csr_ep_id           (csr_ep_id),
      .csr_ep_count        (csr_ep_count),
      .csr_peer_en         (csr_peer_en),
      .csr_plane_mask      (csr_plane_mask),
      .csr_class_mode      (csr_class_mode),
      .csr_ka_period       (csr_ka_period),
      .csr_ka_timeout      (csr_ka_timeout),
      .cal_time            (cal_time),
      .cal_phase           (cal_phase),
      .cal_slot            (cal_slot),
      .cal_realign         (cal_realign),
      .cal_locked          (cal_locked),
      .cal_entry           (cal_entry),
      .ing_voq_nonempty    (ing_voq_nonempty),
      .ing_voq_sched       (ing_voq_sched),
      .ing_cell_valid      (ing_cell_valid),
      .ing_cell_tag        (ing_cell_tag),
      .ing_cell_data       (ing_cell_data),
      .ing_cell_sop        (ing_cell_sop),
      .ing_cell_eop        (ing_cell_eop),
      .ing_cell_size       (ing_cell_size),
      .ing_cell_uncorr     (ing_cell_uncorr),
      .spr_pop_valid       (spr_pop_valid),
      .spr_pop_voq         (spr_pop_voq),
      .spr_pop_tag         (spr_pop_tag),
      .spr_go_valid        (spr_go_valid),
      .spr_go_voq          (spr_go_voq),
      .crd_go_done         (crd_go_done),
      .crd_go_ok           (crd_go_ok),
      .crd_go_seq          (crd_go_seq),
      .crd_go_len          (crd_go_len),
      .crd_voq_elig        (crd_voq_elig),
      .crd_voq_more        (crd_voq_more),
      .crd_quiet           (crd_quiet),
      .crd_peer_upd_valid  (crd_peer_upd_valid),
      .crd_peer_upd_peer   (crd_peer_upd_peer),
      .crd_peer_upd_rx_mask(crd_peer_upd_rx_mask),
      .crd_peer_upd_tx_mask(crd_peer_upd_tx_mask),
      .crd_peer_upd_echoed (crd_peer_upd_echoed),
      .crd_peer_upd_open   (crd_peer_upd_open),
      .crd_ctl_valid       (crd_ctl_valid),
      .crd_ctl_peer        (crd_ctl_peer),
      .crd_ctl_plane_mask  (crd_ctl_plane_mask),
      .crd_ctl_refresh     (crd_ctl_refresh),
      .crd_ctl_payload     (crd_ctl_payload),
      .spr_ctl_ready       (spr_ctl_ready),
      .spr_rx_valid        (spr_rx_valid),
      .spr_rx_plane        (spr_rx_plane),
      .spr_rx_hdr          (spr_rx_hdr),
      .spr_rx_data         (spr_rx_data),
      .rob_rx_ready        (rob_rx_ready),
      .spr_ctl_rx_valid    (spr_ctl_rx_valid),
      .spr_ctl_rx_src      (spr_ctl_rx_src),
      .spr_ctl_rx_seq      (spr_ctl_rx_seq),
      .spr_ctl_rx_payload  (spr_ctl_rx_payload),
      .spr_stamp_valid     (spr_stamp_valid),
      .spr_stamp_src       (spr_stamp_src),
      .spr_stamp_plane     (spr_stamp_plane),
      .spr_stamp_ts        (spr_stamp_ts),
      .spr_stamp_close     (spr_stamp_close),
      .spr_stamp_up_mask   (spr_stamp_up_mask),
      .spr_plane_up        (spr_plane_up),
      .spr_plane_rx_mask   (spr_plane_rx_mask),
      .spr_plane_active    (spr_plane_active),
      .spr_tx_credit_wait  (spr_tx_credit_wait),
      .spr_drop_evt        (spr_drop_evt),
      .spr_tx_cell_evt     (spr_tx_cell_evt),
      .spr_rx_cell_evt     (spr_rx_cell_evt),
      .spr_tx_ctl_evt      (spr_tx_ctl_evt),
      .spr_rx_ctl_evt      (spr_rx_ctl_evt),
      .spr_chk             (spr_chk),
      .sm_kill             (sm_kill),
      .sm_latent           (sm_latent),
      .sm_tv_req           (sm_tv_req)
  );

  rsf_crd u_crd (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .csr_enable            (csr_enable),
      .csr_ep_id             (csr_ep_id),
      .csr_ep_count          (csr_ep_count),
      .csr_peer_en           (csr_peer_en),
      .csr_class_mode        (csr_class_mode),
      .csr_refresh           (csr_refresh),
      .csr_quiet             (csr_quiet),
      .csr_quantum           (csr_quantum),
      .csr_drain_rate        (csr_drain_rate),
      .csr_sched_part        (csr_sched_part),
      .ing_voq_upd_valid     (ing_voq_upd_valid),
      .ing_voq_upd_voq       (ing_voq_upd_voq),
      .ing_voq_upd_cells     (ing_voq_upd_cells),
      .ing_voq_upd_head_len  (ing_voq_upd_head_len),
      .ing_voq_upd_head_sched(ing_voq_upd_head_sched),
      .ing_voq_upd_head_new  (ing_voq_upd_head_new),
      .ing_voq_upd_next_len  (ing_voq_upd_next_len),
      .ing_voq_upd_flush_sop (ing_voq_upd_flush_sop),
      .ing_voq_nonempty      (ing_voq_nonempty),
      .ing_voq_sched         (ing_voq_sched),
      .crd_upd_ready         (crd_upd_ready),
      .spr_go_valid          (spr_go_valid),
      .spr_go_voq            (spr_go_voq),
      .spr_ctl_ready         (spr_ctl_ready),
      .spr_ctl_rx_valid      (spr_ctl_rx_valid),
      .spr_ctl_rx_src        (spr_ctl_rx_src),
      .spr_ctl_rx_seq        (spr_ctl_rx_seq),
      .spr_ctl_rx_payload    (spr_ctl_rx_payload),
      .spr_plane_active      (spr_plane_active),
      .spr_plane_rx_mask     (spr_plane_rx_mask),
      .spr_tx_credit_wait    (spr_tx_credit_wait),
      .rob_sync_ack_valid    (rob_sync_ack_valid),
      .rob_sync_ack_win      (rob_sync_ack_win),
      .rob_free_valid        (rob_free_valid),
      .rob_free_win          (rob_free_win),
      .rob_free_seq          (rob_free_seq),
      .rob_free_epoch        (rob_free_epoch),
      .rob_drain_cells       (rob_drain_cells),
      .crd_go_done           (crd_go_done),
      .crd_go_ok             (crd_go_ok),
      .crd_go_seq            (crd_go_seq),
      .crd_go_len            (crd_go_len),
      .crd_voq_elig          (crd_voq_elig),
      .crd_voq_more          (crd_voq_more),
      .crd_voq_flush_wait    (crd_voq_flush_wait),
      .crd_quiet             (crd_quiet),
      .crd_ctl_valid         (crd_ctl_valid),
      .crd_ctl_peer          (crd_ctl_peer),
      .crd_ctl_plane_mask    (crd_ctl_plane_mask),
      .crd_ctl_refresh       (crd_ctl_refresh),
      .crd_ctl_payload       (crd_ctl_payload),
      .crd_peer_upd_valid    (crd_peer_upd_valid),
      .crd_peer_upd_peer     (crd_peer_upd_peer),
      .crd_peer_upd_rx_mask  (crd_peer_upd_rx_mask),
      .crd_peer_upd_tx_mask  (crd_peer_upd_tx_mask),
      .crd_peer_upd_restart  (crd_peer_upd_restart),
      .crd_peer_upd_echoed   (crd_peer_upd_echoed),
      .crd_peer_upd_open     (crd_peer_upd_open),
      .crd_peer_lost         (crd_peer_lost),
      .crd_win_upd_valid     (crd_win_upd_valid),
      .crd_win_upd_win       (crd_win_upd_win),
      .crd_win_upd_limit     (crd_win_upd_limit),
      .crd_win_upd_src_next  (crd_win_upd_src_next),
      .crd_win_upd_synced    (crd_win_upd_synced),
      .crd_sync_valid        (crd_sync_valid),
      .crd_sync_win          (crd_sync_win),
      .crd_sync_seq          (crd_sync_seq),
      .crd_sync_epoch        (crd_sync_epoch),
      .crd_drop_evt          (crd_drop_evt),
      .crd_resync_evt        (crd_resync_evt),
      .crd_peer_restart_evt  (crd_peer_restart_evt),
      .crd_chk               (crd_chk),
      .sm_kill               (sm_kill),
      .sm_latent             (sm_latent),
      .sm_tv_req             (sm_tv_req)
  );

  rsf_rob u_rob (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .csr_enable          (csr_enable),
      .csr_gap_timeout     (csr_gap_timeout),
      .csr_sched_part      (csr_sched_part),
      .csr_delay           (csr_delay),
      .cal_time            (cal_time),
      .cal_locked          (cal_locked),
      .cal_sf_start        (cal_sf_start),
      .spr_rx_valid        (spr_rx_valid),
      .spr_rx_plane        (spr_rx_plane),
      .spr_rx_hdr          (spr_rx_hdr),
      .spr_rx_data         (spr_rx_data),
      .rob_rx_ready        (rob_rx_ready),
      .spr_stamp_valid     (spr_stamp_valid),
      .spr_stamp_src       (spr_stamp_src),
      .spr_stamp_plane     (spr_stamp_plane),
      .spr_stamp_ts        (spr_stamp_ts),
      .spr_stamp_close     (spr_stamp_close),
      .spr_stamp_up_mask   (spr_stamp_up_mask),
      .spr_plane_up        (spr_plane_up),
      .crd_peer_upd_valid  (crd_peer_upd_valid),
      .crd_peer_upd_peer   (crd_peer_upd_peer),
      .crd_peer_upd_rx_mask(crd_peer_upd_rx_mask),
      .crd_peer_upd_tx_mask(crd_peer_upd_tx_mask),
      .crd_peer_upd_restart(crd_peer_upd_restart),
      .crd_win_upd_valid   (crd_win_upd_valid),
      .crd_win_upd_win     (crd_win_upd_win),
      .crd_win_upd_limit   (crd_win_upd_limit),
      .crd_win_upd_src_next(crd_win_upd_src_next),
      .crd_win_upd_synced  (crd_win_upd_synced),
      .crd_sync_valid      (crd_sync_valid),
      .crd_sync_win        (crd_sync_win),
      .crd_sync_seq        (crd_sync_seq),
      .crd_sync_epoch      (crd_sync_epoch),
      .rob_sync_ack_valid  (rob_sync_ack_valid),
      .rob_sync_ack_win    (rob_sync_ack_win),
      .rob_free_valid      (rob_free_valid),
      .rob_free_win        (rob_free_win),
      .rob_free_seq        (rob_free_seq),
      .rob_free_epoch      (rob_free_epoch),
      .rob_drain_cells     (rob_drain_cells),
      .rob_rel_valid       (rob_rel_valid),
      .rob_rel_win         (rob_rel_win),
      .rob_rel_addr        (rob_rel_addr),
      .rob_rel_sop         (rob_rel_sop),
      .rob_rel_eop         (rob_rel_eop),
      .rob_rel_size        (rob_rel_size),
      .rob_rel_null        (rob_rel_null),
      .rob_rel_flush       (rob_rel_flush),
      .rob_rel_epoch       (rob_rel_epoch),
      .rsm_rel_ready       (rsm_rel_ready),
      .rsm_rd_valid        (rsm_rd_valid),
      .rsm_rd_addr         (rsm_rd_addr),
      .rob_rd_ready        (rob_rd_ready),
      .rob_rd_valid        (rob_rd_valid),
      .rob_rd_data         (rob_rd_data),
      .rob_rd_uncorr       (rob_rd_uncorr),
      .rsm_free_valid      (rsm_free_valid),
      .rsm_free_addr       (rsm_free_addr),
      .rsm_free_win        (rsm_free_win),
      .rsm_free_epoch      (rsm_free_epoch),
      .rob_sched_valid     (rob_sched_valid),
      .rob_sched_src       (rob_sched_src),
      .rob_sched_class     (rob_sched_class),
      .rob_sched_seq       (rob_sched_seq),
      .rob_sched_sop       (rob_sched_sop),
      .rob_sched_eop       (rob_sched_eop),
      .rob_sched_size      (rob_sched_size),
      .rob_sched_uncorr    (rob_sched_uncorr),
      .rob_sched_data      (rob_sched_data),
      .rob_drop_evt        (rob_drop_evt),
      .rob_drop_twice      (rob_drop_twice),
      .rob_ecc_corr_evt    (rob_ecc_corr_evt),
      .rob_chk             (rob_chk),
      .sm_kill             (sm_kill),
      .sm_latent           (sm_latent),
      .sm_tv_req           (sm_tv_req)
  );

  rsf_rsm u_rsm (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .csr_enable       (csr_enable),
      .csr_sched_timeout(csr_sched_timeout),
      .cal_time         (cal_time),
      .rob_rel_valid    (rob_rel_valid),
      .rob_rel_win      (rob_rel_win),
      .rob_rel_addr     (rob_rel_addr),
      .rob_rel_sop      (rob_rel_sop),
      .rob_rel_eop      (rob_rel_eop),
      .rob_rel_size     (rob_rel_size),
      .rob_rel_null     (rob_rel_null),
      .rob_rel_flush    (rob_rel_flush),
      .rob_rel_epoch    (rob_rel_epoch),
      .rsm_rel_ready    (rsm_rel_ready),
      .rsm_rd_valid     (rsm_rd_valid),
      .rsm_rd_addr      (rsm_rd_addr),
      .rob_rd_ready     (rob_rd_ready),
      .rob_rd_valid     (rob_rd_valid),
      .rob_rd_data      (rob_rd_data),
      .rob_rd_uncorr    (rob_rd_uncorr),
      .rsm_free_valid   (rsm_free_valid),
      .rsm_free_addr    (rsm_free_addr),
      .rsm_free_win     (rsm_free_win),
      .rsm_free_epoch   (rsm_free_epoch),
      .rob_sched_valid  (rob_sched_valid),
      .rob_sched_src    (rob_sched_src),
      .rob_sched_class  (rob_sched_class),
      .rob_sched_seq    (rob_sched_seq),
      .rob_sched_sop    (rob_sched_sop),
      .rob_sched_eop    (rob_sched_eop),
      .rob_sched_size   (rob_sched_size),
      .rob_sched_uncorr (rob_sched_uncorr),
      .rob_sched_data   (rob_sched_data),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tkeep     (m_axis_tkeep),
      .m_axis_tlast     (m_axis_tlast),
      .m_axis_tid       (m_axis_tid),
      .m_axis_tdest     (m_axis_tdest),
      .m_axis_tuser     (m_axis_tuser),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .rsm_drop_evt     (rsm_drop_evt),
      .rsm_pkt_out_evt  (rsm_pkt_out_evt),
      .rsm_chk          (rsm_chk),
      .sm_kill          (sm_kill),
      .sm_latent        (sm_latent),
      .sm_tv_req        (sm_tv_req)
  );

  rsf_cal u_cal (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .sf_pulse         (sf_pulse),
      .csr_enable       (csr_enable),
      .csr_tb_load      (csr_tb_load),
      .csr_tb_arm       (csr_tb_arm),
      .csr_cal_wr_valid (csr_cal_wr_valid),
      .csr_cal_addr     (csr_cal_addr),
      .csr_cal_wr_data  (csr_cal_wr_data),
      .csr_cal_rd_valid (csr_cal_rd_valid),
      .csr_cal_swap_arm (csr_cal_swap_arm),
      .cal_time         (cal_time),
      .cal_phase        (cal_phase),
      .cal_slot         (cal_slot),
      .cal_sf_start     (cal_sf_start),
      .cal_realign      (cal_realign),
      .cal_locked       (cal_locked),
      .cal_tb_loaded    (cal_tb_loaded),
      .cal_swapped      (cal_swapped),
      .cal_bank         (cal_bank),
      .cal_pulse_offgrid(cal_pulse_offgrid),
      .cal_pulse_missing(cal_pulse_missing),
      .cal_entry        (cal_entry),
      .cal_rd_ready     (cal_rd_ready),
      .cal_rd_data      (cal_rd_data),
      .cal_chk          (cal_chk),
      .sm_latent        (sm_latent),
      .sm_tv_req        (sm_tv_req)
  );

  rsf_csr u_csr (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .paddr               (paddr),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .irq                 (irq),
      .csr_enable          (csr_enable),
      .csr_fail_silent     (csr_fail_silent),
      .csr_ep_id           (csr_ep_id),
      .csr_plane_mask      (csr_plane_mask),
      .csr_ep_count        (csr_ep_count),
      .csr_class_mode      (csr_class_mode),
      .csr_delay           (csr_delay),
      .csr_peer_en         (csr_peer_en),
      .csr_ka_period       (csr_ka_period),
      .csr_ka_timeout      (csr_ka_timeout),
      .csr_refresh         (csr_refresh),
      .csr_quiet           (csr_quiet),
      .csr_gap_timeout     (csr_gap_timeout),
      .csr_sched_timeout   (csr_sched_timeout),
      .csr_sched_part      (csr_sched_part),
      .csr_quantum         (csr_quantum),
      .csr_drain_rate      (csr_drain_rate),
      .csr_voq_cap         (csr_voq_cap),
      .csr_tv_period       (csr_tv_period),
      .csr_tb_load         (csr_tb_load),
      .csr_tb_arm          (csr_tb_arm),
      .csr_cal_wr_valid    (csr_cal_wr_valid),
      .csr_cal_addr        (csr_cal_addr),
      .csr_cal_wr_data     (csr_cal_wr_data),
      .csr_cal_rd_valid    (csr_cal_rd_valid),
      .csr_cal_swap_arm    (csr_cal_swap_arm),
      .csr_chk             (csr_chk),
      .cal_time            (cal_time),
      .cal_sf_start        (cal_sf_start),
      .cal_locked          (cal_locked),
      .cal_tb_loaded       (cal_tb_loaded),
      .cal_swapped         (cal_swapped),
      .cal_bank            (cal_bank),
      .cal_pulse_offgrid   (cal_pulse_offgrid),
      .cal_pulse_missing   (cal_pulse_missing),
      .cal_rd_ready        (cal_rd_ready),
      .cal_rd_data         (cal_rd_data),
      .spr_plane_up        (spr_plane_up),
      .spr_plane_active    (spr_plane_active),
      .spr_tx_cell_evt     (spr_tx_cell_evt),
      .spr_rx_cell_evt     (spr_rx_cell_evt),
      .spr_tx_ctl_evt      (spr_tx_ctl_evt),
      .spr_rx_ctl_evt      (spr_rx_ctl_evt),
      .crd_quiet           (crd_quiet),
      .crd_resync_evt      (crd_resync_evt),
      .crd_peer_restart_evt(crd_peer_restart_evt),
      .ing_pkt_in_evt      (ing_pkt_in_evt),
      .rsm_pkt_out_evt     (rsm_pkt_out_evt),
      .ecc_corr_evt        (ing_ecc_corr_evt | rob_ecc_corr_evt),
      .drop_evt            (drop_evt),
      .drop_twice          (drop_twice),
      .sm_fault            (fault),
      .sm_fault_status     (sm_fault_status),
      .sm_latent           (sm_latent)
  );

  rsf_sm u_sm (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .latent_fault   (latent_fault),
      .csr_fail_silent(csr_fail_silent),
      .csr_tv_period  (csr_tv_period),
      .ing_chk        (ing_chk),
      .spr_chk        (spr_chk),
      .crd_chk        (crd_chk),
      .cal_chk        (cal_chk),
      .rob_chk        (rob_chk),
      .rsm_chk        (rsm_chk),
      .csr_chk        (csr_chk),
      .sm_latent      (sm_latent),
      .sm_tv_req      (sm_tv_req),
      .sm_kill        (sm_kill),
      .sm_fault       (fault),
      .sm_fault_status(sm_fault_status)
  );

endmodule
