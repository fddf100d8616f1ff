// Port bundle of rsf_rob for its unit testbenches
interface rob_if (
    input logic clk
);

  logic         rst_n;
  logic         csr_enable;
  logic [ 15:0] csr_gap_timeout;
  logic [  8:0] csr_sched_part;
  logic [ 12:0] csr_delay;
  logic [ 47:0] cal_time;
  logic         cal_locked;
  logic         spr_rx_valid;
  logic [  1:0] spr_rx_plane;
  logic [ 63:0] spr_rx_hdr;
  logic [511:0] spr_rx_data;
  logic [767:0] crd_win_limit;
  logic [ 63:0] crd_win_synced;
  logic [767:0] crd_win_src_next;
  logic         crd_win_sync_valid;
  logic [  5:0] crd_win_sync_win;
  logic [ 11:0] crd_win_sync_seq;
  logic         rsm_rel_ready;
  logic         rsm_rd_valid;
  logic [  8:0] rsm_rd_addr;
  logic         rsm_free_valid;
  logic [  8:0] rsm_free_addr;
  logic [  5:0] rsm_free_win;
  logic         sm_kill;
  logic         sm_latent;
  logic         sm_tv_req;

  logic         rob_rx_ready;
  logic [767:0] rob_win_freed;
  logic         rob_rel_valid;
  logic [  5:0] rob_rel_win;
  logic [  8:0] rob_rel_addr;
  logic         rob_rel_sop;
  logic         rob_rel_eop;
  logic [  5:0] rob_rel_size;
  logic         rob_rel_null;
  logic         rob_rel_sched;
  logic         rob_rel_flush;
  logic         rob_rd_ready;
  logic         rob_rd_valid;
  logic [511:0] rob_rd_data;
  logic         rob_rd_uncorr;
  logic [ 10:0] rob_drop_evt;
  logic         rob_ecc_corr_evt;
  logic [  6:0] rob_chk;

endinterface
