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

  // source side
  logic [767:0] ing_voq_cells;
  logic [383:0] ing_voq_head_len;
  logic         spr_sent_valid;
  logic [  5:0] spr_sent_voq;
  logic         spr_ctl_ready;
  logic         spr_ctl_rx_valid;
  logic [  3:0] spr_ctl_rx_src;
  logic [ 11:0] spr_ctl_rx_seq;
  logic [495:0] spr_ctl_rx_payload;
  logic [  3:0] spr_plane_active;
  logic [767:0] rob_win_freed;

  // safety
  logic         sm_kill;
  logic         sm_latent;
  logic         sm_tv_req;

  // outputs
  logic [ 63:0] crd_voq_elig;
  logic [767:0] crd_voq_next_seq;
  logic         crd_quiet;
  logic         crd_ctl_valid;
  logic [  3:0] crd_ctl_peer;
  logic [  3:0] crd_ctl_plane_mask;
  logic [495:0] crd_ctl_payload;
  logic [767:0] crd_win_limit;
  logic [ 63:0] crd_win_synced;
  logic [767:0] crd_win_src_next;
  logic         crd_win_sync_valid;
  logic [  5:0] crd_win_sync_win;
  logic [ 11:0] crd_win_sync_seq;
  logic [  0:0] crd_drop_evt;
  logic         crd_resync_evt;
  logic         crd_peer_restart_evt;
  logic [  6:0] crd_chk;

endinterface
