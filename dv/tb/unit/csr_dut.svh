// rsf_csr under test, with its clock and an APB transfer

logic        clk = 1'b0;
logic        rst_n;
logic [15:0] paddr;
logic        psel;
logic        penable;
logic        pwrite;
logic [31:0] pwdata;
logic [ 3:0] pstrb;
logic [ 2:0] pprot;
logic [31:0] prdata;
logic        pready;
logic        pslverr;
logic        irq;
logic        csr_enable;
logic        csr_fail_silent;
logic [ 3:0] csr_ep_id;
logic [ 3:0] csr_plane_mask;
logic [ 4:0] csr_ep_count;
logic [ 7:0] csr_class_mode;
logic [12:0] csr_delay;
logic [15:0] csr_peer_en;
logic [15:0] csr_ka_period;
logic [15:0] csr_ka_timeout;
logic [15:0] csr_refresh;
logic [15:0] csr_quiet;
logic [15:0] csr_gap_timeout;
logic [15:0] csr_sched_timeout;
logic [ 8:0] csr_sched_part;
logic [31:0] csr_quantum;
logic [15:0] csr_drain_rate;
logic [11:0] csr_voq_cap;
logic [15:0] csr_tv_period;
logic [47:0] csr_tb_load;
logic        csr_tb_arm;
logic        csr_cal_wr_valid;
logic [11:0] csr_cal_addr;
logic [ 7:0] csr_cal_wr_data;
logic        csr_cal_rd_valid;
logic        csr_cal_swap_arm;
logic [ 6:0] csr_chk;
logic [47:0] cal_time;
logic        cal_sf_start;
logic        cal_locked;
logic        cal_tb_loaded;
logic        cal_swapped;
logic        cal_bank;
logic        cal_pulse_offgrid;
logic        cal_pulse_missing;
logic        cal_rd_ready;
logic [ 7:0] cal_rd_data;
logic [ 3:0] spr_plane_up;
logic [ 3:0] spr_plane_active;
logic [ 3:0] spr_tx_cell_evt;
logic [ 3:0] spr_rx_cell_evt;
logic        spr_tx_ctl_evt;
logic        spr_rx_ctl_evt;
logic        crd_quiet;
logic        crd_resync_evt;
logic        crd_peer_restart_evt;
logic        ing_pkt_in_evt;
logic        rsm_pkt_out_evt;
logic        ecc_corr_evt;
logic [31:0] drop_evt;
logic [31:0] drop_twice;
logic        sm_fault;
logic [55:0] sm_fault_status;
logic        sm_latent;

int          errors = 0;
logic [31:0] read_data;
logic        read_error;
int          wait_cycles;

always #5 clk = ~clk;

rsf_csr dut (
    .clk                 (clk),
    .rst_n               (rst_n),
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
    .ecc_corr_evt        (ecc_corr_evt),
    .drop_evt            (drop_evt),
    .drop_twice          (drop_twice),
    .sm_fault            (sm_fault),
    .sm_fault_status     (sm_fault_status),
    .sm_latent           (sm_latent)
);

task automatic fail(string what);
  $display("%%Error: %s at %0t", what, $time);
  errors++;
endtask

// one APB transfer, setup then access until pready
task automatic transfer(bit write, logic [15:0] addr, logic [31:0] data, logic [3:0] strobes);
  @(negedge clk);
  psel = 1'b1;
  penable = 1'b0;
  pwrite = write;
  paddr = addr;
  pwdata = data;
  pstrb = write ? strobes : 4'h0;
  @(negedge clk);
  penable = 1'b1;
  wait_cycles = -1;
  do begin
    @(posedge clk);
    wait_cycles++;
  end while (!pready);
  read_data  = prdata;
  read_error = pslverr;
  @(negedge clk);
  psel = 1'b0;
  penable = 1'b0;
endtask

task automatic reset_inputs();
  rst_n = 1'b0;
  psel = 1'b0;
  penable = 1'b0;
  pwrite = 1'b0;
  paddr = '0;
  pwdata = '0;
  pstrb = '0;
  pprot = '0;
  cal_time = '0;
  cal_sf_start = 1'b0;
  cal_locked = 1'b1;
  cal_tb_loaded = 1'b0;
  cal_swapped = 1'b0;
  cal_bank = 1'b0;
  cal_pulse_offgrid = 1'b0;
  cal_pulse_missing = 1'b0;
  cal_rd_data = '0;
  spr_plane_up = '0;
  spr_plane_active = '0;
  spr_tx_cell_evt = '0;
  spr_rx_cell_evt = '0;
  spr_tx_ctl_evt = 1'b0;
  spr_rx_ctl_evt = 1'b0;
  crd_quiet = 1'b0;
  crd_resync_evt = 1'b0;
  crd_peer_restart_evt = 1'b0;
  ing_pkt_in_evt = 1'b0;
  rsm_pkt_out_evt = 1'b0;
  ecc_corr_evt = 1'b0;
  drop_evt = '0;
  drop_twice = '0;
  sm_fault = 1'b0;
  sm_fault_status = '0;
  sm_latent = 1'b0;
endtask
