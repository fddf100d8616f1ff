// rsf_ing under test, with its clock and the inputs it idles at

logic         clk = 1'b0;
logic         rst_n;
logic [127:0] s_axis_tdata;
logic [ 15:0] s_axis_tkeep;
logic         s_axis_tlast;
logic [  3:0] s_axis_tdest;
logic [  1:0] s_axis_tuser;
logic         s_axis_tvalid;
logic         s_axis_tready;
logic         csr_enable;
logic [  3:0] csr_ep_id;
logic [  4:0] csr_ep_count;
logic [ 15:0] csr_peer_en;
logic [  7:0] csr_class_mode;
logic [ 11:0] csr_voq_cap;
logic         cal_locked;
logic [ 15:0] crd_peer_lost;
logic         crd_upd_ready;
logic [ 63:0] crd_voq_flush_wait;
logic         spr_pop_valid;
logic [  5:0] spr_pop_voq;
logic [  1:0] spr_pop_tag;
logic         spr_go_valid;
logic [  5:0] spr_go_voq;
logic         crd_go_done;
logic         crd_go_ok;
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
logic         ing_cell_valid;
logic [  1:0] ing_cell_tag;
logic [511:0] ing_cell_data;
logic         ing_cell_sop;
logic         ing_cell_eop;
logic [  5:0] ing_cell_size;
logic         ing_cell_uncorr;
logic [  7:0] ing_drop_evt;
logic         ing_pkt_in_evt;
logic         ing_ecc_corr_evt;
logic [  6:0] ing_chk;
logic         sm_kill;
logic         sm_latent;
logic         sm_tv_req;

always #5 clk = ~clk;

rsf_ing dut (
    .clk                   (clk),
    .rst_n                 (rst_n),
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
    .spr_pop_valid         (spr_pop_valid),
    .spr_pop_voq           (spr_pop_voq),
    .spr_pop_tag           (spr_pop_tag),
    .spr_go_valid          (spr_go_valid),
    .spr_go_voq            (spr_go_voq),
    .crd_go_done           (crd_go_done),
    .crd_go_ok             (crd_go_ok),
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

int     errors = 0;
longint cycle = 0;

always @(posedge clk) cycle <= cycle + 1;

task automatic fail(string what);
  $display("%%Error: %s at cycle %0d", what, cycle);
  errors++;
  if (errors > 20) $fatal(1, "too many errors");
endtask

// Every class in credit mode, four endpoints, this one is endpoint 0
task automatic reset_inputs();
  rst_n = 0;
  s_axis_tdata = '0;
  s_axis_tkeep = '0;
  s_axis_tlast = 0;
  s_axis_tdest = '0;
  s_axis_tuser = '0;
  s_axis_tvalid = 0;
  csr_enable = 1;
  csr_ep_id = 4'd0;
  csr_ep_count = 5'd4;
  csr_peer_en = 16'hFFFF;
  csr_class_mode = '0;
  csr_voq_cap = 12'd2047;
  cal_locked = 1;
  crd_peer_lost = '0;
  crd_upd_ready = 1;
  crd_voq_flush_wait = '0;
  spr_pop_valid = 0;
  spr_pop_voq = '0;
  spr_pop_tag = '0;
  spr_go_valid = 0;
  spr_go_voq = '0;
  crd_go_done = 0;
  crd_go_ok = 0;
  sm_kill = 0;
  sm_latent = 0;
  sm_tv_req = 0;
endtask
