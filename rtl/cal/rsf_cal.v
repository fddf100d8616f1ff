// Timebase, superframe grid and double-buffered calendar.
// The slot counters run from reset, and the synchronized pulse restarts them
// and, when software has armed a load value, loads the timebase and sets the
// lock. Once locked, a pulse within one cycle of the expected boundary counts
// as on the grid, and an armed load then waits for that boundary. A pulse
// further off realigns counters and timebase by the same step. We judge each
// pulse five cycles before we act on it and warn rsf_spr in between, so no
// cell is loaded across the jump. The calendar banks themselves sit in
// rsf_cal_table.
module rsf_cal (
    clk,
    rst_n,
    sf_pulse,
    csr_enable,
    csr_tb_load,
    csr_tb_arm,
    csr_cal_wr_valid,
    csr_cal_addr,
    csr_cal_wr_data,
    csr_cal_rd_valid,
    csr_cal_swap_arm,
    cal_time,
    cal_phase,
    cal_slot,
    cal_sf_start,
    cal_realign,
    cal_locked,
    cal_tb_loaded,
    cal_swapped,
    cal_bank,
    cal_pulse_offgrid,
    cal_pulse_missing,
    cal_entry,
    cal_rd_ready,
    cal_rd_data,
    cal_chk,
    sm_latent,
    sm_tv_req
);

  // The shared include files hold constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  `include "rsf_regs.vh"
  `include "rsf_drop.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer EntryBusW = RSF_NUM_PLANES * RSF_CAL_ENTRY_W;
  localparam integer StepW = RSF_SLOT_W + RSF_PHASE_W + 1;
  localparam integer PhaseLastInt = RSF_SLOT_CYCLES - 1;
  localparam integer SlotLastInt = RSF_SLOTS - 1;
  localparam integer SlotHalfLastInt = RSF_SLOTS / 2 - 1;
  localparam integer StepForwardInt = RSF_SF_CYCLES / 2;
  localparam [RSF_PHASE_W-1:0] PhaseLast = PhaseLastInt[RSF_PHASE_W-1:0];
  localparam [RSF_SLOT_W-1:0] SlotLast = SlotLastInt[RSF_SLOT_W-1:0];
  localparam [RSF_SLOT_W-1:0] SlotHalfLast = SlotHalfLastInt[RSF_SLOT_W-1:0];
  localparam [StepW-1:0] StepForward = StepForwardInt[StepW-1:0];
  localparam integer RealignLead = 5;
  localparam integer LeadPhaseInt = PhaseLastInt - RealignLead;
  localparam [RSF_PHASE_W-1:0] LeadPhase = LeadPhaseInt[RSF_PHASE_W-1:0];
  localparam integer NumErr = 13;

  input wire clk;
  input wire rst_n;
  input wire sf_pulse;
  // The timebase runs whether or not the block is enabled, so software can
  // lock before it enables traffic. No checked comparator or adder sits here,
  // so the test-vector request has no user either.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire csr_enable;
  input wire [RSF_TIME_W-1:0] csr_tb_load;
  input wire csr_tb_arm;
  input wire csr_cal_wr_valid;
  input wire [RSF_CAL_AW-2:0] csr_cal_addr;
  input wire [RSF_CAL_ENTRY_W-1:0] csr_cal_wr_data;
  input wire csr_cal_rd_valid;
  input wire csr_cal_swap_arm;
  output wire [RSF_TIME_W-1:0] cal_time;
  output wire [RSF_PHASE_W-1:0] cal_phase;
  output wire [RSF_SLOT_W-1:0] cal_slot;
  output wire cal_sf_start;
  output wire cal_realign;
  output wire cal_locked;
  output wire cal_tb_loaded;
  output wire cal_swapped;
  output wire cal_bank;
  output wire cal_pulse_offgrid;
  output wire cal_pulse_missing;
  output wire [EntryBusW-1:0] cal_entry;
  output wire cal_rd_ready;
  output wire [RSF_CAL_ENTRY_W-1:0] cal_rd_data;
  output wire [RSF_CHK_W-1:0] cal_chk;
  input wire sm_latent;
  input wire sm_tv_req;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [     NumErr-1:0] reg_err;

  wire                   pulse_sync;
  wire                   pulse_prev_q;
  wire                   pulse_edge;
  wire                   pulse_take;
  wire [RealignLead-1:0] lead_q;
  wire                   pulse_now;
  wire                   sf_last_ahead;
  wire                   near_ahead;
  wire                   load_ahead;
  wire                   move_ahead;
  wire                   step_ahead;
  wire                   load_pend_q;
  wire                   move_pend_q;
  wire                   step_pend_q;
  wire                   realign_q;
  wire [RSF_PHASE_W-1:0] phase_q;
  wire [RSF_PHASE_W-1:0] phase_d;
  wire [ RSF_SLOT_W-1:0] slot_q;
  wire [ RSF_SLOT_W-1:0] slot_d;
  wire                   phase_last;
  wire                   sf_last;
  wire                   check_cycle;
  wire                   load;
  wire                   realign_end;
  wire                   move;
  wire                   step;
  wire [      StepW-1:0] step_q;
  wire [      StepW-1:0] step_d;
  wire [ RSF_TIME_W-1:0] time_q;
  wire [ RSF_TIME_W-1:0] time_d;
  wire [ RSF_TIME_W-1:0] time_addend;
  wire                   locked_q;
  wire                   seen_q;
  wire                   seen_d;
  wire                   missing_d;
  wire                   tb_loaded_q;
  wire                   offgrid_q;
  wire                   missing_q;

  wire                   bank_q;
  wire                   swapped_q;
  wire                   ack_q;
  wire                   entry_error;

  // superframe pulse
  // The pulse acts 5 cycles after the detected edge, and the boundary it
  // makes comes 8 or 9 cycles after the pin rises.
  rsf_sync2 u_pulse_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (sf_pulse),
      .q    (pulse_sync)
  );

  rsf_preg #(
      .WIDTH(1)
  ) u_pulse_prev (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (pulse_sync),
      .q    (pulse_prev_q),
      .err  (reg_err[0])
  );

  assign pulse_edge = pulse_sync & ~pulse_prev_q;

  // grid position
  assign phase_last = (phase_q == PhaseLast);
  assign sf_last = phase_last & (slot_q == SlotLast);
  assign check_cycle = (slot_q == {RSF_SLOT_W{1'b0}}) & (phase_q == 1);

  // pulse decisions
  // A pulse is judged on the grid position it will meet RealignLead cycles
  // later, when it acts. Nothing else moves the counters in between, because
  // an edge that comes while one is pending is ignored. A locked endpoint
  // accepts one cycle of error either way, because capture through the
  // synchronizer can vary by one cycle.
  assign pulse_take = pulse_edge & ~(|lead_q);
  assign sf_last_ahead = (slot_q == SlotLast) & (phase_q == LeadPhase);
  assign near_ahead = (slot_q == SlotLast) & (phase_q >= LeadPhase - 1'b1) &
                      (phase_q <= LeadPhase + 1'b1);
  assign load_ahead = csr_tb_arm;
  assign move_ahead = locked_q ? ~near_ahead : ~sf_last_ahead;
  assign step_ahead = ~csr_tb_arm & locked_q & ~near_ahead;

  rsf_preg #(
      .WIDTH(RealignLead)
  ) u_lead (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({lead_q[RealignLead-2:0], pulse_take}),
      .q    (lead_q),
      .err  (reg_err[10])
  );

  rsf_preg #(
      .WIDTH(4)
  ) u_pend (
      .clk(clk),
      .rst_n(rst_n),
      .lat(sm_latent),
      .en(1'b1),
      .d({
        pulse_take ? {load_ahead, move_ahead, step_ahead} :
                     {load_pend_q & ~load, move_pend_q, step_pend_q},
        (pulse_take & (load_ahead | move_ahead)) | (realign_q & ~realign_end)
      }),
      .q({load_pend_q, move_pend_q, step_pend_q, realign_q}),
      .err(reg_err[11])
  );

  // The pulse acts here
  // An armed load that does not move the counters waits for the last cycle
  // of the superframe, which is one cycle before or after the pulse when the
  // pulse is one cycle off. The warning then lasts until the load.
  assign pulse_now = lead_q[RealignLead-1];
  assign load = load_pend_q & (move_pend_q ? pulse_now : sf_last);
  assign realign_end = move_pend_q ? pulse_now : load;
  assign move = pulse_now & move_pend_q;
  assign step = pulse_now & step_pend_q;

  // phase and slot counters
  assign phase_d = (move | phase_last) ? {RSF_PHASE_W{1'b0}} : phase_q + 1'b1;
  assign slot_d = move ? {RSF_SLOT_W{1'b0}} : (phase_last ? slot_q + 1'b1 : slot_q);

  rsf_preg #(
      .WIDTH(RSF_PHASE_W)
  ) u_phase (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (phase_d),
      .q    (phase_q),
      .err  (reg_err[1])
  );

  rsf_preg #(
      .WIDTH(RSF_SLOT_W)
  ) u_slot (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (slot_d),
      .q    (slot_q),
      .err  (reg_err[2])
  );

  // realignment step
  // step_q is the timebase correction for a realigning pulse in this cycle
  // (back to the last boundary in the first half of the superframe, forward
  // to the next one in the second half). We keep it as a down counter so the
  // 48-bit adder starts from a flop.
  assign step_d = (move | sf_last) ? {StepW{1'b0}} :
                  ((slot_q == SlotHalfLast) & phase_last) ? StepForward : step_q - 1'b1;

  rsf_preg #(
      .WIDTH(StepW)
  ) u_step (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (step_d),
      .q    (step_q),
      .err  (reg_err[3])
  );

  // timebase
  assign time_addend = step ? {{(RSF_TIME_W - StepW) {step_q[StepW-1]}}, step_q} :
                              {{(RSF_TIME_W - 1) {1'b0}}, 1'b1};
  assign time_d = load ? csr_tb_load : time_q + time_addend;

  rsf_preg #(
      .WIDTH(RSF_TIME_W)
  ) u_time (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (time_d),
      .q    (time_q),
      .err  (reg_err[4])
  );

  // lock and pulse reports
  assign seen_d = pulse_now | (seen_q & ~check_cycle);
  assign missing_d = locked_q & check_cycle & ~seen_q;

  rsf_preg #(
      .WIDTH(1)
  ) u_locked (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (locked_q | load),
      .q    (locked_q),
      .err  (reg_err[5])
  );

  rsf_preg #(
      .WIDTH(1)
  ) u_seen (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (seen_d),
      .q    (seen_q),
      .err  (reg_err[6])
  );

  rsf_preg #(
      .WIDTH(1)
  ) u_tb_loaded (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (load),
      .q    (tb_loaded_q),
      .err  (reg_err[7])
  );

  rsf_preg #(
      .WIDTH(1)
  ) u_offgrid (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (step),
      .q    (offgrid_q),
      .err  (reg_err[8])
  );

  rsf_preg #(
      .WIDTH(1)
  ) u_missing (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (missing_d),
      .q    (missing_q),
      .err  (reg_err[9])
  );

  // calendar banks
  rsf_cal_table u_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .lat             (sm_latent),
      .phase           (phase_q),
      .slot            (slot_q),
      .move            (move),
      .sf_last         (sf_last),
      .csr_cal_wr_valid(csr_cal_wr_valid),
      .csr_cal_addr    (csr_cal_addr),
      .csr_cal_wr_data (csr_cal_wr_data),
      .csr_cal_rd_valid(csr_cal_rd_valid),
      .csr_cal_swap_arm(csr_cal_swap_arm),
      .bank            (bank_q),
      .swapped         (swapped_q),
      .entry           (cal_entry),
      .rd_ready        (ack_q),
      .rd_data         (cal_rd_data),
      .entry_error     (entry_error),
      .err             (reg_err[12])
  );

  // outputs
  assign cal_time = time_q;
  assign cal_phase = phase_q;
  assign cal_slot = slot_q;
  assign cal_sf_start = (phase_q == {RSF_PHASE_W{1'b0}}) & (slot_q == {RSF_SLOT_W{1'b0}});
  assign cal_realign = realign_q;
  assign cal_locked = locked_q;
  assign cal_tb_loaded = tb_loaded_q;
  assign cal_swapped = swapped_q;
  assign cal_bank = bank_q;
  assign cal_pulse_offgrid = offgrid_q;
  assign cal_pulse_missing = missing_q;
  assign cal_rd_ready = ack_q;

  // A calendar entry with bad parity only empties its slot. It is reported in
  // the ECC1 class, which never raises fault, because an unwritten calendar
  // word can read back with any parity.
  assign cal_chk = ({{(RSF_CHK_W - 1) {1'b0}}, |reg_err} << RSF_CHK_PARITY) |
                   ({{(RSF_CHK_W - 1) {1'b0}}, entry_error} << RSF_CHK_ECC1);

endmodule
