// rsf_csr with rsf_cal behind it, a pulse pin on one grid and the calendar events

localparam int SF_CYCLES = 18432;
localparam int PULSE_HIGH = 4;
localparam int SWEEP_END = 9000;

logic        clk = 1'b0;
logic        rst_n;
logic        sf_pulse;
logic [15:0] paddr;
logic        psel;
logic        penable;
logic        pwrite;
logic [31:0] pwdata;
logic [ 3:0] pstrb;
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
logic [ 4:0] cal_phase;
logic [ 9:0] cal_slot;
logic        cal_sf_start;
logic        cal_realign;
logic        cal_locked;
logic        cal_tb_loaded;
logic        cal_swapped;
logic        cal_bank;
logic        cal_pulse_offgrid;
logic        cal_pulse_missing;
logic [31:0] cal_entry;
logic        cal_rd_ready;
logic [ 7:0] cal_rd_data;
logic [ 6:0] cal_chk;

always #5 clk = ~clk;

rsf_csr csr (
    .clk                 (clk),
    .rst_n               (rst_n),
    .paddr               (paddr),
    .psel                (psel),
    .penable             (penable),
    .pwrite              (pwrite),
    .pwdata              (pwdata),
    .pstrb               (pstrb),
    .pprot               (3'b000),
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
    .spr_plane_up        (4'h0),
    .spr_plane_active    (4'h0),
    .spr_tx_cell_evt     (4'h0),
    .spr_rx_cell_evt     (4'h0),
    .spr_tx_ctl_evt      (1'b0),
    .spr_rx_ctl_evt      (1'b0),
    .crd_quiet           (1'b0),
    .crd_resync_evt      (1'b0),
    .crd_peer_restart_evt(1'b0),
    .ing_pkt_in_evt      (1'b0),
    .rsm_pkt_out_evt     (1'b0),
    .ecc_corr_evt        (1'b0),
    .drop_evt            (32'h0),
    .drop_twice          (32'h0),
    .sm_fault            (1'b0),
    .sm_fault_status     (56'h0),
    .sm_latent           (1'b0)
);

rsf_cal cal (
    .clk              (clk),
    .rst_n            (rst_n),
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
    .sm_latent        (1'b0),
    .sm_tv_req        (1'b0)
);

int     errors = 0;
longint cycle = 0;
longint next_pulse = -1;
int     pulse_hold = 0;
longint last_boundary = -1;
longint last_swap = -1;
longint last_load = -1;
logic [47:0] boundary_time[longint];
logic [31:0] read_data;
logic        read_error;
int          wait_cycles;

task automatic fail(string what);
  $display("%%Error: %s at cycle %0d", what, cycle);
  errors++;
endtask

// cycle count, the pulse pin and the events of the calendar, all at the negative edge
always @(negedge clk) begin
  cycle++;
  if (next_pulse >= 0 && cycle == next_pulse) begin
    pulse_hold = PULSE_HIGH;
    next_pulse = next_pulse + SF_CYCLES;
  end
  sf_pulse = pulse_hold > 0;
  if (pulse_hold > 0) pulse_hold--;
  if (rst_n) begin
    if (cal_sf_start) begin
      last_boundary = cycle;
      boundary_time[cycle] = cal_time;
    end
    if (cal_swapped) last_swap = cycle;
    if (cal_tb_loaded) last_load = cycle;
    // The calendar sweep ends a little after 8,192 cycles, and ECC1 is
    // judged only from then on.
    if (csr_chk !== 7'b0 || (cal_chk !== 7'b0 && cycle > SWEEP_END))
      fail($sformatf("checker flags %b %b", cal_chk, csr_chk));
  end
end

task automatic transfer(bit write, logic [15:0] addr, logic [31:0] data);
  @(negedge clk);
  psel = 1'b1;
  penable = 1'b0;
  pwrite = write;
  paddr = addr;
  pwdata = data;
  pstrb = write ? 4'hF : 4'h0;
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

// Reset, enable, pulses on one grid from 50 cycles on, and the calendar sweep done
task automatic start_up();
  rst_n = 1'b0;
  sf_pulse = 1'b0;
  psel = 1'b0;
  penable = 1'b0;
  pwrite = 1'b0;
  paddr = '0;
  pwdata = '0;
  pstrb = '0;
  repeat (3) @(posedge clk);
  rst_n = 1'b1;
  repeat (4) @(negedge clk);
  transfer(1'b1, 16'h004, 32'h1);
  next_pulse = cycle + 50;
  while (cycle < 3 * SF_CYCLES / 2 || last_boundary < 0) @(negedge clk);
endtask
