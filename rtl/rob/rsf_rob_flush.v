// Sync flush of the resequencer. The old presence row of a synced window is
// walked one entry per free cycle of the reorder table, and every address read
// is freed and counted. The sync is answered as soon as the walk is over, and
// the window is then owed a flush descriptor, which the window pipeline sends
// as a request of its own when the release queue has room. Until then the
// window neither releases nor skips, so a host that holds m_axis never delays
// the answer.
module rsf_rob_flush (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        lat,
    input  wire        sync_done,
    input  wire [ 5:0] sync_win,
    input  wire [63:0] sync_row,
    input  wire        port_busy,
    input  wire [13:0] order_rdata,
    input  wire        owed_take,
    input  wire [ 5:0] owed_take_win,
    output wire        read_valid,
    output wire [11:0] read_addr,
    output wire        read_q,
    output wire        free_valid,
    output wire [ 8:0] free_addr,
    output wire        drop_valid,
    output wire        walk_done,
    output wire        ack_valid,
    output wire [ 5:0] ack_win,
    output wire [63:0] owed,
    output wire        owed_valid,
    output wire [ 5:0] owed_win,
    output wire        fsm_err,
    output wire        err
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  `include "rsf_fsm_codes.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer OffsetW = 6;
  localparam integer OrderCheckW = 5;

  wire [             RSF_FSM_W-1:0] state_q;
  reg  [             RSF_FSM_W-1:0] state_d;
  wire [            RSF_WINDOW-1:0] row_q;
  reg  [            RSF_WINDOW-1:0] row_d;
  wire [             RSF_WIN_W-1:0] win_q;
  wire [               OffsetW-1:0] bit_idx;
  wire                              take_q;
  reg  [RSF_ROB_AW+OrderCheckW-1:0] raw_q;
  wire [           OrderCheckW-1:0] check_unused;
  wire                              single_unused;
  wire                              double;
  reg                               issue;
  reg                               hand_over;
  reg                               state_err;
  wire [           RSF_NUM_WIN-1:0] owed_q;
  reg  [           RSF_NUM_WIN-1:0] owed_d;
  wire                              pick_valid_q;
  wire [             RSF_WIN_W-1:0] pick_q;
  wire [             RSF_WIN_W-1:0] owed_next;
  wire [                       3:0] err_vec;

  rsf_rob_lowest u_lowest (
      .bits (row_q),
      .index(bit_idx)
  );

  // Walk
  always @* begin
    state_d   = state_q;
    row_d     = row_q;
    issue     = 1'b0;
    hand_over = 1'b0;
    state_err = 1'b0;
    case (state_q)
      RSF_FSM_S0: begin
        if (sync_done) begin
          row_d   = sync_row;
          state_d = RSF_FSM_S1;
        end
      end
      RSF_FSM_S1: begin
        issue = (|row_q) & ~port_busy;
        if (issue) begin
          row_d[bit_idx] = 1'b0;
        end
        if (!(|row_q) && !read_q && !take_q) begin
          state_d = RSF_FSM_S2;
        end
      end
      RSF_FSM_S2: begin
        hand_over = 1'b1;
        state_d   = RSF_FSM_S0;
      end
      default: begin
        state_err = 1'b1;
      end
    endcase
  end

  rsf_preg #(
      .WIDTH      (RSF_FSM_W),
      .RESET_VALUE(RSF_FSM_S0)
  ) u_state (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (state_d),
      .q    (state_q),
      .err  (err_vec[0])
  );

  rsf_preg #(
      .WIDTH(RSF_WINDOW + RSF_WIN_W + 1 + 1 + 1 + RSF_WIN_W)
  ) u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .lat(lat),
      .en(1'b1),
      .d({
        row_d,
        (state_q == RSF_FSM_S0) ? sync_win : win_q,
        issue,
        read_q,
        hand_over,
        hand_over ? win_q : ack_win
      }),
      .q({row_q, win_q, read_q, take_q, ack_valid, ack_win}),
      .err(err_vec[1])
  );

  assign read_valid = issue;
  assign read_addr  = {win_q, bit_idx};
  assign walk_done  = hand_over;

  // The entry is registered before it is decoded. A bad entry is not freed,
  // because its address may belong to a live cell.
  always @(posedge clk) begin
    if (read_q) begin
      raw_q <= order_rdata[RSF_ROB_AW+OrderCheckW-1:0];
    end
  end

  rsf_rob_ocode u_code (
      .enc_data  ({RSF_ROB_AW{1'b0}}),
      .lat       (1'b0),
      .enc_check (check_unused),
      .dec_data  (raw_q[RSF_ROB_AW-1:0]),
      .dec_check (raw_q[RSF_ROB_AW+:OrderCheckW]),
      .dec_fixed (free_addr),
      .dec_single(single_unused),
      .dec_double(double)
  );

  assign free_valid = take_q & ~double;
  assign drop_valid = take_q;

  // Windows owed a flush descriptor. A second sync of an owed window needs
  // no second descriptor, because nothing of the window has been released
  // in between.
  always @* begin
    owed_d = owed_q;
    if (owed_take) begin
      owed_d[owed_take_win] = 1'b0;
    end
    if (hand_over) begin
      owed_d[win_q] = 1'b1;
    end
  end

  rsf_preg #(
      .WIDTH(RSF_NUM_WIN)
  ) u_owed (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (owed_d),
      .q    (owed_q),
      .err  (err_vec[2])
  );

  // The lowest owed window is picked from the next value, so the pick is
  // never a window whose descriptor has just been sent
  rsf_rob_lowest u_owed_lowest (
      .bits (owed_d),
      .index(owed_next)
  );

  rsf_preg #(
      .WIDTH(1 + RSF_WIN_W)
  ) u_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({|owed_d, owed_next}),
      .q    ({pick_valid_q, pick_q}),
      .err  (err_vec[3])
  );

  assign owed       = owed_q;
  assign owed_valid = pick_valid_q;
  assign owed_win   = pick_q;
  assign fsm_err    = state_err;
  assign err        = |err_vec;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_flush = ^{check_unused, single_unused};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
