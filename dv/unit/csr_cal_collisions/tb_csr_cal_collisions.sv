// rsf_csr with rsf_cal behind it: arm writes that meet a superframe boundary
module tb_csr_cal_collisions;

  localparam int SF_CYCLES = 18432;
  localparam int PULSE_HIGH = 4;
  // far enough before the boundary for any judging lead
  localparam int PLAINLY_BEFORE = -40;
  localparam logic [47:0] LOAD_BASE = 48'h0000_7000_0000;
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
    do @(posedge clk); while (!pready);
    read_data  = prdata;
    read_error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // A write whose access cycle is the given cycle, counted at the negative edge
  task automatic write_in_cycle(longint access, logic [15:0] addr, logic [31:0] data);
    do begin
      @(negedge clk);
      #1;
    end while (cycle < access - 2);
    if (cycle != access - 2) fail("test error: access cycle missed");
    transfer(1'b1, addr, data);
    if (read_error) fail($sformatf("write to %04x refused", addr));
  endtask

  function automatic longint next_boundary();
    longint boundary = last_boundary;
    while (boundary < cycle + 400) boundary += SF_CYCLES;
    return boundary;
  endfunction

  // An arm written at an offset from a boundary, and the boundary that takes
  // it. The event may follow its boundary by a few cycles.
  task automatic arm_at(string what, logic [15:0] addr, int offset);
    longint boundary = next_boundary();
    longint taken;
    longint before_swap = last_swap;
    longint before_load = last_load;
    logic [47:0] value = LOAD_BASE + 48'(offset + 100) * 48'h1_0000;
    if (addr == 16'h088) begin
      transfer(1'b1, 16'h080, value[31:0]);
      transfer(1'b1, 16'h084, {16'h0, value[47:32]});
    end
    write_in_cycle(boundary + offset, addr, 32'h1);
    while (cycle < boundary + 2 * SF_CYCLES + 10 &&
           (addr == 16'h094 ? last_swap == before_swap : last_load == before_load))
      @(negedge clk);
    taken = addr == 16'h094 ? last_swap : last_load;
    if (taken - boundary >= 0 && taken - boundary <= 8) taken = boundary;
    else if (taken - boundary - SF_CYCLES >= 0 && taken - boundary - SF_CYCLES <= 8)
      taken = boundary + SF_CYCLES;
    if (taken == (addr == 16'h094 ? before_swap : before_load))
      fail($sformatf("%s written at offset %0d never taken", what, offset));
    else if (offset >= 0 && taken != boundary + SF_CYCLES)
      fail($sformatf("%s written %0d cycles after the boundary in cycle %0d taken in cycle %0d, not at the following boundary",
                     what, offset, boundary, taken));
    else if (offset <= PLAINLY_BEFORE && taken != boundary)
      fail($sformatf("%s written %0d cycles before the boundary in cycle %0d taken in cycle %0d", what,
                     -offset, boundary, taken));
    else if (taken != boundary && taken != boundary + SF_CYCLES)
      fail($sformatf("%s written at offset %0d taken in cycle %0d, boundaries %0d and %0d", what, offset,
                     taken, boundary, boundary + SF_CYCLES));
    if (addr == 16'h088 && boundary_time.exists(taken) && boundary_time[taken] != value)
      fail($sformatf("timebase %h at the boundary of the load, TB_LOAD held %h", boundary_time[taken], value));
    $display("%s written at offset %0d taken %0s", what, offset,
             taken == boundary ? "at that boundary" : "at the following boundary");
    transfer(1'b0, addr, '0);
    if (read_data != 32'h0) fail($sformatf("%s still reads %h after it was taken", what, read_data));
  endtask

  initial begin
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

    // pulses on one grid from here on, and the calendar sweep done
    next_pulse = cycle + 50;
    while (cycle < 3 * SF_CYCLES / 2 || last_boundary < 0) @(negedge clk);

    // TB_CTRL.ARM and the pulse, then CAL_CTRL.ARM and the boundary
    arm_at("TB_CTRL.ARM", 16'h088, PLAINLY_BEFORE);
    arm_at("TB_CTRL.ARM", 16'h088, 0);
    arm_at("TB_CTRL.ARM", 16'h088, -1);
    arm_at("TB_CTRL.ARM", 16'h088, 1);
    arm_at("CAL_CTRL.ARM", 16'h094, PLAINLY_BEFORE);
    arm_at("CAL_CTRL.ARM", 16'h094, 0);
    arm_at("CAL_CTRL.ARM", 16'h094, -1);
    arm_at("CAL_CTRL.ARM", 16'h094, 1);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #(10 * 20 * SF_CYCLES);
    $fatal(1, "watchdog timeout");
  end

endmodule
