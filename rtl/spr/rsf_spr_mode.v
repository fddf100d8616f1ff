// Mode change hold of the slot selector. A VOQ whose head packet is of the
// other kind than its last cell waits until 4,160 cycles have passed since
// the last cell of the old kind in its class. The counters are shared by the
// VOQs of a class, so a VOQ may wait longer than its own cells need but
// never less.
module rsf_spr_mode (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        sm_latent,
    input  wire        take_sched,
    input  wire [ 5:0] sched_voq,
    input  wire        take_data,
    input  wire [ 5:0] data_voq,
    input  wire [ 5:0] entry_voq,
    output reg  [63:0] credit_wait,
    output wire        entry_wait,
    output wire        err
);

  `include "rsf_params.vh"

  localparam integer ModeHoldW = 13;
  localparam [ModeHoldW-1:0] ModeHoldCycles = 13'd4160;
  localparam integer ModeLeftW = RSF_NUM_CLASSES * ModeHoldW;

  wire    [RSF_NUM_VOQ-1:0] mode_last_sched_q;
  reg     [RSF_NUM_VOQ-1:0] mode_last_sched_d;
  wire    [  ModeLeftW-1:0] mode_sched_left_q;
  reg     [  ModeLeftW-1:0] mode_sched_left_d;
  wire    [  ModeLeftW-1:0] mode_credit_left_q;
  reg     [  ModeLeftW-1:0] mode_credit_left_d;
  wire    [            1:0] err_vec;
  integer                   mode_index;
  integer                   wait_index;

  always @* begin
    mode_last_sched_d  = mode_last_sched_q;
    mode_sched_left_d  = mode_sched_left_q;
    mode_credit_left_d = mode_credit_left_q;
    for (mode_index = 0; mode_index < RSF_NUM_CLASSES; mode_index = mode_index + 1) begin
      if (mode_sched_left_q[mode_index*ModeHoldW+:ModeHoldW] != {ModeHoldW{1'b0}}) begin
        mode_sched_left_d[mode_index*ModeHoldW+:ModeHoldW] =
            mode_sched_left_q[mode_index*ModeHoldW+:ModeHoldW] - 1'b1;
      end
      if (mode_credit_left_q[mode_index*ModeHoldW+:ModeHoldW] != {ModeHoldW{1'b0}}) begin
        mode_credit_left_d[mode_index*ModeHoldW+:ModeHoldW] =
            mode_credit_left_q[mode_index*ModeHoldW+:ModeHoldW] - 1'b1;
      end
    end
    if (take_sched) begin
      mode_last_sched_d[sched_voq] = 1'b1;
      mode_sched_left_d[sched_voq[RSF_CLASS_W-1:0]*ModeHoldW+:ModeHoldW] = ModeHoldCycles;
    end
    if (take_data) begin
      mode_last_sched_d[data_voq] = 1'b0;
      mode_credit_left_d[data_voq[RSF_CLASS_W-1:0]*ModeHoldW+:ModeHoldW] = ModeHoldCycles;
    end
  end

  rsf_preg #(
      .WIDTH(RSF_NUM_VOQ)
  ) u_mode_last (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (mode_last_sched_d),
      .q    (mode_last_sched_q),
      .err  (err_vec[0])
  );

  rsf_preg #(
      .WIDTH(2 * ModeLeftW)
  ) u_mode_left (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({mode_sched_left_d, mode_credit_left_d}),
      .q    ({mode_sched_left_q, mode_credit_left_q}),
      .err  (err_vec[1])
  );

  always @* begin
    for (wait_index = 0; wait_index < RSF_NUM_VOQ; wait_index = wait_index + 1) begin
      credit_wait[wait_index] = mode_last_sched_q[wait_index] &&
          (mode_sched_left_q[(wait_index%RSF_NUM_CLASSES)*ModeHoldW+:ModeHoldW] !=
           {ModeHoldW{1'b0}});
    end
  end

  assign entry_wait = !mode_last_sched_q[entry_voq] &&
      (mode_credit_left_q[entry_voq[RSF_CLASS_W-1:0]*ModeHoldW+:ModeHoldW] != {ModeHoldW{1'b0}});

  assign err = |err_vec;

endmodule
