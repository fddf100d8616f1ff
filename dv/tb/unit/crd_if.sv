// Port bundle of rsf_crd for its unit testbenches
interface crd_if (
    input logic clk
);

  logic         rst_n;

  // configuration
  logic         csr_enable;
  logic [  3:0] csr_ep_id;
  logic [  4:0] csr_ep_count;
  logic [ 15:0] csr_peer_en;
  logic [  7:0] csr_class_mode;
  logic [ 15:0] csr_refresh;
  logic [ 15:0] csr_quiet;
  logic [ 31:0] csr_quantum;
  logic [ 15:0] csr_drain_rate;
  logic [  8:0] csr_sched_part;

  // VOQ updates and packet go
  logic         ing_voq_upd_valid;
  logic [  5:0] ing_voq_upd_voq;
  logic [ 11:0] ing_voq_upd_cells;
  logic [  5:0] ing_voq_upd_head_len;
  logic         ing_voq_upd_head_sched;
  logic         ing_voq_upd_head_new;
  logic [  5:0] ing_voq_upd_next_len;
  logic         ing_voq_upd_flush_sop;
  logic [ 63:0] ing_voq_nonempty;
  logic [ 63:0] ing_voq_sched;
  logic         crd_upd_ready;
  logic         spr_go_valid;
  logic [  5:0] spr_go_voq;

  // control cells
  logic         spr_ctl_ready;
  logic         spr_ctl_rx_valid;
  logic [  3:0] spr_ctl_rx_src;
  logic [ 11:0] spr_ctl_rx_seq;
  logic [495:0] spr_ctl_rx_payload;
  logic [  3:0] spr_plane_rx_mask;
  logic [  3:0] spr_plane_active;
  logic [  3:0] spr_tx_credit_wait;

  // rob
  logic         rob_sync_ack_valid;
  logic [  5:0] rob_sync_ack_win;
  logic         rob_free_valid;
  logic [  5:0] rob_free_win;
  logic [ 11:0] rob_free_seq;
  logic [  2:0] rob_free_epoch;
  logic [  9:0] rob_drain_cells;

  // safety
  logic         sm_kill;
  logic         sm_latent;
  logic         sm_tv_req;

  // outputs
  logic         crd_go_done;
  logic         crd_go_ok;
  logic [ 11:0] crd_go_seq;
  logic [  5:0] crd_go_len;
  logic [ 63:0] crd_voq_elig;
  logic [ 63:0] crd_voq_more;
  logic [ 63:0] crd_voq_flush_wait;
  logic         crd_quiet;
  logic         crd_ctl_valid;
  logic [  3:0] crd_ctl_peer;
  logic [  3:0] crd_ctl_plane_mask;
  logic         crd_ctl_refresh;
  logic [495:0] crd_ctl_payload;
  logic         crd_peer_upd_valid;
  logic [  3:0] crd_peer_upd_peer;
  logic [  3:0] crd_peer_upd_rx_mask;
  logic [  3:0] crd_peer_upd_tx_mask;
  logic         crd_peer_upd_restart;
  logic         crd_peer_upd_echoed;
  logic [  3:0] crd_peer_upd_open;
  logic [ 15:0] crd_peer_lost;
  logic         crd_win_upd_valid;
  logic [  5:0] crd_win_upd_win;
  logic [ 11:0] crd_win_upd_limit;
  logic [ 11:0] crd_win_upd_src_next;
  logic         crd_win_upd_synced;
  logic         crd_sync_valid;
  logic [  5:0] crd_sync_win;
  logic [ 11:0] crd_sync_seq;
  logic [  2:0] crd_sync_epoch;
  logic [  0:0] crd_drop_evt;
  logic         crd_resync_evt;
  logic         crd_peer_restart_evt;
  logic [  6:0] crd_chk;

  // scheduler visits in the compute stage, probed inside the unit
  logic         probe_visit;
  logic [  5:0] probe_visit_win;

endinterface
