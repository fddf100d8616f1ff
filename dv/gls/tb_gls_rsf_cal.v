`timescale 1ns / 10ps
// Gate-level reset run of rsf_cal with calendar accesses through the SRAM macros
module tb_gls_rsf_cal;

  `include "rsf_params.vh"
  `include "rsf_regs.vh"
  `include "rsf_drop.vh"

  localparam integer EntryBusW = RSF_NUM_PLANES * RSF_CAL_ENTRY_W;
  localparam integer ResetCycles = 8;
  localparam integer IdleCycles = 200;
  localparam integer AccessLimit = 64;
  localparam integer SweepCycles = 2 * RSF_CAL_WORDS + 200;
  localparam integer Words = 6;

  reg                           clk;
  reg                           rst_n;
  reg                           csr_cal_wr_valid;
  reg     [     RSF_CAL_AW-2:0] csr_cal_addr;
  reg     [RSF_CAL_ENTRY_W-1:0] csr_cal_wr_data;
  reg                           csr_cal_rd_valid;
  wire    [     RSF_TIME_W-1:0] cal_time;
  wire    [    RSF_PHASE_W-1:0] cal_phase;
  wire    [     RSF_SLOT_W-1:0] cal_slot;
  wire                          cal_sf_start;
  wire                          cal_locked;
  wire                          cal_tb_loaded;
  wire                          cal_swapped;
  wire                          cal_bank;
  wire                          cal_pulse_offgrid;
  wire                          cal_pulse_missing;
  wire    [      EntryBusW-1:0] cal_entry;
  wire                          cal_rd_ready;
  wire    [RSF_CAL_ENTRY_W-1:0] cal_rd_data;
  wire    [      RSF_CHK_W-1:0] cal_chk;

  reg     [     RSF_CAL_AW-2:0] word_addr         [0:Words-1];
  reg     [RSF_CAL_ENTRY_W-1:0] word_data         [0:Words-1];
  integer                       errors;
  integer                       index;
  integer                       cycle;

  rsf_cal dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .sf_pulse         (1'b0),
      .csr_enable       (1'b0),
      .csr_tb_load      ({RSF_TIME_W{1'b0}}),
      .csr_tb_arm       (1'b0),
      .csr_cal_wr_valid (csr_cal_wr_valid),
      .csr_cal_addr     (csr_cal_addr),
      .csr_cal_wr_data  (csr_cal_wr_data),
      .csr_cal_rd_valid (csr_cal_rd_valid),
      .csr_cal_swap_arm (1'b0),
      .cal_time         (cal_time),
      .cal_phase        (cal_phase),
      .cal_slot         (cal_slot),
      .cal_sf_start     (cal_sf_start),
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

  initial clk = 1'b0;
  always #7.8125 clk = ~clk;

  // Every output must be known, and the status outputs keep their reset
  // value while there is no pulse and no access. The read data is left out
  // because the macro output stays unknown until its first read.
  task check_idle;
    input [8*24-1:0] phase;
    begin
      if (^{cal_time, cal_phase, cal_slot, cal_sf_start, cal_bank, cal_entry} === 1'bx) begin
        $display(
            "ERROR %0s: unknown output at %0t, time %h phase %h slot %h start %b bank %b entry %h",
            phase, $time, cal_time, cal_phase, cal_slot, cal_sf_start, cal_bank, cal_entry);
        errors = errors + 1;
      end
      if ({cal_locked, cal_tb_loaded, cal_swapped, cal_pulse_offgrid, cal_pulse_missing,
           cal_rd_ready, cal_chk} !== {(6 + RSF_CHK_W) {1'b0}}) begin
        $display("ERROR %0s: status outputs %b at %0t", phase, {
                 cal_locked, cal_tb_loaded, cal_swapped, cal_pulse_offgrid, cal_pulse_missing,
                 cal_rd_ready, cal_chk}, $time);
        errors = errors + 1;
      end
    end
  endtask

  task access;
    input write;
    input [RSF_CAL_AW-2:0] addr;
    input [RSF_CAL_ENTRY_W-1:0] data;
    begin
      @(negedge clk);
      csr_cal_wr_valid = write;
      csr_cal_rd_valid = !write;
      csr_cal_addr = addr;
      csr_cal_wr_data = data;
      cycle = 0;
      @(negedge clk);
      while (cal_rd_ready !== 1'b1 && cycle < AccessLimit) begin
        cycle = cycle + 1;
        @(negedge clk);
      end
      if (cycle == AccessLimit) begin
        $display("ERROR no answer to the access of word %0d", addr);
        errors = errors + 1;
      end else if (!write && cal_rd_data !== {^data[RSF_CAL_ENTRY_W-2:0], data[RSF_CAL_ENTRY_W-2:0]}) begin
        $display("ERROR word %0d read %h, written %h", addr, cal_rd_data, data);
        errors = errors + 1;
      end
      @(posedge clk);
      #1;
      csr_cal_wr_valid = 1'b0;
      csr_cal_rd_valid = 1'b0;
    end
  endtask

  initial begin
    errors = 0;
    rst_n = 1'b0;
    csr_cal_wr_valid = 1'b0;
    csr_cal_rd_valid = 1'b0;
    csr_cal_addr = {(RSF_CAL_AW - 1) {1'b0}};
    csr_cal_wr_data = {RSF_CAL_ENTRY_W{1'b0}};

    // words at both ends and inside
    word_addr[0] = 0;
    word_addr[1] = 1;
    word_addr[2] = 17;
    word_addr[3] = RSF_CAL_WORDS / 4;
    word_addr[4] = RSF_CAL_WORDS / 2 - 2;
    word_addr[5] = RSF_CAL_WORDS / 2 - 1;
    for (index = 0; index < Words; index = index + 1) begin
      word_data[index] = 8'h5a ^ (index * 37);
    end

    // reset from X
    repeat (ResetCycles) @(posedge clk);
    #1 check_idle("in reset");
    @(negedge clk);
    rst_n = 1'b1;
    repeat (IdleCycles) begin
      @(posedge clk);
      #1 check_idle("after reset");
    end

    // accesses ahead of the sweep, then after it
    for (index = 0; index < Words; index = index + 1) begin
      access (1'b1, word_addr[index], word_data[index]);
    end
    for (index = 0; index < Words; index = index + 1) begin
      access (1'b0, word_addr[index], word_data[index]);
    end
    repeat (SweepCycles) @(posedge clk);
    #1 check_idle("after sweep");
    for (index = 0; index < Words; index = index + 1) begin
      access (1'b0, word_addr[index], word_data[index]);
      word_data[index] = ~word_data[index];
      access (1'b1, word_addr[index], word_data[index]);
      access (1'b0, word_addr[index], word_data[index]);
    end
    repeat (2) @(posedge clk);
    #1 check_idle("at the end");

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
