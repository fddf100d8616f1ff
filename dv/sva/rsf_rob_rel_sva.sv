// Bound checker for rsf_rob_rel: enqueue latency, release events and the exact release cycle
module rsf_rob_rel_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [47:0] cal_time,
    input logic        cal_sf_start,
    input logic [12:0] csr_delay,
    input logic        arr_valid,
    input logic [23:0] arr_ts,
    input logic [23:0] arr_rel,
    input logic        arr_ok,
    input logic        enq_valid,
    input logic [ 8:0] enq_addr,
    input logic [23:0] enq_rel,
    input logic        rel_valid,
    input logic [ 8:0] rel_addr,
    input logic        rel_drop,
    input logic        rel_mismatch,
    input logic        rel_stepped,
    input logic [ 9:0] sched_cells,
    input logic [ 8:0] csr_sched_part
);

  // rel_valid is 4 cycles ahead of T, and the release time sits in the
  // checker's own copy taken at enqueue
  localparam int ReleaseAhead = 4;

  logic   [23:0] release_time_q[512];
  longint        admitted_at_q [  $];
  longint        cycle_q;
  logic          enq_late_q;
  logic          enq_spare_q;
  logic          stepped;
  logic   [23:0] time_prev_q;
  logic   [23:0] boundary_q;
  logic   [12:0] delay_prev_q;
  logic          stamp_new;
  logic   [23:0] rel_span;
  logic   [23:0] release_due;
  logic   [ 1:0] stamp_new_q;
  logic   [23:0] boundary_a_q  [  2];
  logic   [12:0] delay_prev_a_q[  2];

  // A cell admitted 8 cycles ahead still reaches its head in time only if
  // rob enqueues it in the cycle of arr_ok or the next.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= 0;
      time_prev_q <= '0;
      enq_late_q <= 1'b0;
      enq_spare_q <= 1'b0;
      admitted_at_q.delete();
    end else begin
      cycle_q <= cycle_q + 1;
      time_prev_q <= cal_time[23:0];
      if (arr_ok) admitted_at_q.push_back(cycle_q);
      enq_spare_q <= enq_valid && admitted_at_q.size() == 0;
      if (enq_valid) begin
        release_time_q[enq_addr] <= enq_rel;
        if (admitted_at_q.size() > 0) void'(admitted_at_q.pop_front());
      end
      enq_late_q <= admitted_at_q.size() > 0 && cycle_q - admitted_at_q[0] > 1;
    end
  end

  a_enq_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) !enq_late_q)
  else $error("rsf_rob_rel cell enqueued more than 1 cycle after arr_ok");

  a_enq_admitted :
  assert property (@(posedge clk) disable iff (!rst_n) !enq_spare_q)
  else $error("rsf_rob_rel enqueue without an admitted cell");

  // A release decided just before a step of the timebase cannot meet it.
  assign stepped = cal_time[23:0] != time_prev_q + 24'd1;

  a_drop_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid && rel_drop |-> rel_mismatch != rel_stepped)
  else $error("rsf_rob_rel drop without exactly one reason");

  a_kind_needs_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rel_mismatch || rel_stepped) |-> rel_valid && rel_drop)
  else $error("rsf_rob_rel drop reason without a dropped cell");

  // The sum is cut to 24 bits so that it wraps with the stamp
  assign release_due = 24'(cal_time[23:0] + 24'(ReleaseAhead));

  a_exact_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid && !rel_drop && !stepped |-> release_time_q[rel_addr] == release_due)
  else $error("rsf_rob_rel released away from its exact cycle");

  // After D went down, no admitted cell of the new superframe is released
  // among the cells of the old D
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boundary_q   <= '0;
      delay_prev_q <= '0;
    end else if (cal_sf_start) begin
      boundary_q   <= cal_time[23:0];
      delay_prev_q <= csr_delay;
    end
  end

  // The superframe of a stamp is taken in the arrival cycle, and the
  // decision leaves two cycles later.
  assign stamp_new = !(arr_ts - boundary_q >= 24'h80_0000);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_new_q <= '0;
    end else begin
      stamp_new_q <= {stamp_new_q[0], arr_valid && stamp_new};
      boundary_a_q[0] <= boundary_q;
      boundary_a_q[1] <= boundary_a_q[0];
      delay_prev_a_q[0] <= delay_prev_q;
      delay_prev_a_q[1] <= delay_prev_a_q[0];
    end
  end

  assign rel_span = arr_rel - boundary_a_q[1];

  a_new_d_after_old :
  assert property (@(posedge clk) disable iff (!rst_n)
      arr_ok && stamp_new_q[1] |-> rel_span >= 24'(delay_prev_a_q[1]))
  else $error("rsf_rob_rel admitted a cell of the new D among the old D's releases");

  a_partition :
  assert property (@(posedge clk) disable iff (!rst_n) sched_cells <= 10'd512)
  else $error("rsf_rob_rel partition count out of range");

endmodule

bind rsf_rob_rel rsf_rob_rel_sva u_rob_rel_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .cal_time      (cal_time),
    .cal_sf_start  (cal_sf_start),
    .csr_delay     (csr_delay),
    .arr_valid     (arr_valid),
    .arr_ts        (arr_ts),
    .arr_rel       (arr_rel),
    .arr_ok        (arr_ok),
    .enq_valid     (enq_valid),
    .enq_addr      (enq_addr),
    .enq_rel       (enq_rel),
    .rel_valid     (rel_valid),
    .rel_addr      (rel_addr),
    .rel_drop      (rel_drop),
    .rel_mismatch  (rel_mismatch),
    .rel_stepped   (rel_stepped),
    .sched_cells   (sched_cells),
    .csr_sched_part(csr_sched_part)
);
