// Bound checker for rsf_cal: grid, timebase, swap and calendar port
module rsf_cal_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        pulse_sync,
    input logic        csr_tb_arm,
    input logic        csr_cal_wr_valid,
    input logic        csr_cal_rd_valid,
    input logic [47:0] cal_time,
    input logic [ 4:0] cal_phase,
    input logic [ 9:0] cal_slot,
    input logic        cal_sf_start,
    input logic        cal_realign,
    input logic        cal_locked,
    input logic        cal_tb_loaded,
    input logic        cal_swapped,
    input logic        cal_bank,
    input logic        cal_pulse_offgrid,
    input logic [31:0] cal_entry,
    input logic        cal_rd_ready
);

  localparam int SlotCycles = 18;
  localparam int PlaneOffset = 4;
  localparam int NumPlanes = 4;
  localparam int RealignLead = 5;

  // Grid
  a_phase_range :
  assert property (@(posedge clk) disable iff (!rst_n) cal_phase < SlotCycles)
  else $error("rsf_cal phase %0d out of range", cal_phase);

  a_phase_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_phase != SlotCycles - 1 |=> cal_phase == $past(
      cal_phase
  ) + 5'd1 || cal_sf_start)
  else $error("rsf_cal phase skipped outside a realignment");

  a_phase_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_phase == SlotCycles - 1 |=> cal_phase == 5'd0)
  else $error("rsf_cal phase did not wrap");

  a_sf_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_sf_start == (cal_phase == 5'd0 && cal_slot == 10'd0))
  else $error("rsf_cal sf_start disagrees with the counters");

  // Timebase and lock
  a_time_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !cal_tb_loaded && !cal_pulse_offgrid |-> cal_time == $past(
      cal_time
  ) + 48'd1)
  else $error("rsf_cal timebase jumped without a load or realignment");

  a_lock_holds :
  assert property (@(posedge clk) disable iff (!rst_n) cal_locked |=> cal_locked)
  else $error("rsf_cal lock dropped");

  a_load_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) cal_tb_loaded |-> cal_sf_start && cal_locked)
  else $error("rsf_cal load away from a boundary");

  a_offgrid_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_pulse_offgrid |-> cal_sf_start && cal_locked)
  else $error("rsf_cal realignment report away from a boundary");

  // A pulse acts RealignLead cycles after its edge and is judged against the
  // grid as it stands then. An edge while one is pending is ignored. Pulse
  // capture may vary by one cycle, so a locked endpoint takes a pulse within
  // one cycle of the boundary as on the grid and realigns beyond that. An
  // armed load on the grid lands on the grid's own boundary.
  logic                   sync_prev;
  logic [RealignLead-1:0] pending;
  logic                   arm_taken;
  logic                   sf_last_q;

  wire                    pulse_edge = pulse_sync && !sync_prev;
  wire                    pulse_taken = pulse_edge && pending == '0;
  wire                    pulse_acts = pending[RealignLead-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_prev <= 1'b0;
      pending   <= '0;
      arm_taken <= 1'b0;
      sf_last_q <= 1'b0;
    end else begin
      sync_prev <= pulse_sync;
      sf_last_q <= sf_last;
      pending   <= {pending[RealignLead-2:0], pulse_taken};
      if (pulse_taken) arm_taken <= csr_tb_arm;
    end
  end

  wire near_boundary = (cal_slot == 10'd1023 && cal_phase >= 5'd16) ||
                       (cal_slot == 10'd0 && cal_phase == 5'd0);
  wire sf_last = cal_slot == 10'd1023 && cal_phase == 5'(SlotCycles - 1);

  a_grid_tolerance :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_locked && pulse_acts && !arm_taken && near_boundary |=>
      !cal_pulse_offgrid && cal_time == $past(
      cal_time
  ) + 48'd1)
  else $error("rsf_cal pulse within one cycle of the grid moved the timebase");

  a_realign_beyond :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_locked && pulse_acts && !arm_taken && !near_boundary |=> cal_pulse_offgrid && cal_sf_start)
  else $error("rsf_cal pulse off the grid not realigned");

  a_load_on_armed_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      pulse_acts && arm_taken && !(cal_locked && near_boundary) |=> cal_tb_loaded && cal_sf_start)
  else $error("rsf_cal armed pulse did not load the timebase");

  a_load_on_grid :
  assert property (@(posedge clk) disable iff (!rst_n)
      pulse_acts && arm_taken && cal_locked && near_boundary |->
      ##[0:2] (cal_tb_loaded && cal_sf_start && sf_last_q))
  else $error("rsf_cal armed pulse on the grid did not load at the expected boundary");

  // rsf_spr stops deciding slots while the warning is up, so it must cover
  // every jump of the counters or the timebase for RealignLead cycles. An
  // armed load on the grid ends it at the load, one cycle either way.
  logic [3:0] realign_cycles;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) realign_cycles <= '0;
    else realign_cycles <= cal_realign ? realign_cycles + 4'd1 : 4'd0;
  end

  a_realign_span :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_realign |-> realign_cycles < RealignLead + (arm_taken ? 1 : 0))
  else $error("rsf_cal realignment warning longer than %0d cycles", RealignLead);

  a_realign_min :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      cal_realign
  ) |-> realign_cycles >= RealignLead - (arm_taken ? 1 : 0))
  else $error("rsf_cal realignment warning shorter than %0d cycles", RealignLead);

  a_realign_acts :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(cal_realign) |-> cal_sf_start)
  else $error("rsf_cal realignment warning ended away from a boundary");

  a_jump_warned :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && (cal_tb_loaded || cal_pulse_offgrid || (cal_sf_start && !$past(
      sf_last
  ))) |-> $past(
      cal_realign
  ))
  else $error("rsf_cal counters or timebase jumped without a warning");

  // Bank swap
  a_bank_only_at_swap :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && cal_bank != $past(
      cal_bank
  ) |-> cal_swapped)
  else $error("rsf_cal bank changed without a swap");

  a_swap_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) cal_swapped |-> cal_sf_start)
  else $error("rsf_cal swap away from a boundary");

  // Entries change only in the cycle after their plane's slot start, or when
  // a realignment clears them at the new boundary
  for (genvar plane = 0; plane < NumPlanes; plane++) begin : g_entry
    a_entry_timing :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && cal_entry[8*plane+:8] != $past(
        cal_entry[8*plane+:8]
    ) |-> $past(
        cal_phase
    ) == PlaneOffset * plane || cal_sf_start)
    else $error("rsf_cal plane %0d entry changed mid-slot", plane);
  end

  // Calendar port
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) !(csr_cal_wr_valid && csr_cal_rd_valid))
  else $error("rsf_cal read and write requested together");

  a_ready_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) cal_rd_ready |-> $past(
      csr_cal_wr_valid || csr_cal_rd_valid
  ) && !$past(
      cal_rd_ready
  ))
  else $error("rsf_cal ready without a request");

endmodule

bind rsf_cal rsf_cal_sva u_cal_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .pulse_sync       (pulse_sync),
    .csr_tb_arm       (csr_tb_arm),
    .csr_cal_wr_valid (csr_cal_wr_valid),
    .csr_cal_rd_valid (csr_cal_rd_valid),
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
    .cal_entry        (cal_entry),
    .cal_rd_ready     (cal_rd_ready)
);
