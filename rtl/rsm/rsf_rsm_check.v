// Check walk of the credit classes and the read port of the resequencing memory.
// The walk takes the next packet from the queue while the one before it is
// delivered, reads each of its cells once only to see the SECDED result and
// holds the packet with its verdict until the fetch engine takes it. A packet
// of one cell, or one already dropped, needs no check and is held at once.
// The delivery reads go ahead of the check reads on the shared read port, and
// a small queue of tags sends each returning word to the slots or to the walk.
module rsf_rsm_check (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       head_valid,
    input  wire       head_drop,
    input  wire [2:0] head_epoch,
    input  wire [5:0] head_win,
    input  wire [8:0] head_addr,
    input  wire [5:0] head_cells,
    input  wire [5:0] head_size,
    output wire       pop,
    output wire       check_link_rd,
    output wire [8:0] check_link_addr,
    input  wire       check_link_go,
    input  wire [8:0] link_next,
    input  wire       link_bad,
    output wire       ready_valid,
    output wire       ready_drop,
    output wire       ready_bad,
    output wire [2:0] ready_epoch,
    output wire [5:0] ready_win,
    output wire [8:0] ready_addr,
    output wire [5:0] ready_cells,
    output wire [5:0] ready_size,
    input  wire       ready_take,
    input  wire       fetch_rd_valid,
    input  wire [8:0] fetch_rd_addr,
    output wire       fetch_rd_go,
    output wire       rsm_rd_valid,
    output wire [8:0] rsm_rd_addr,
    input  wire       rob_rd_ready,
    input  wire       rob_rd_valid,
    input  wire       rob_rd_uncorr,
    output wire       slot_fill,
    output wire       fsm_err,
    output wire       chk_parity,
    input  wire       sm_latent
);

  // Shared constants, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  `include "rsf_fsm_codes.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CountW = RSF_SIZE_W;
  localparam [CountW-1:0] OneCell = 1;

  // Held packet {drop, epoch, win, head, cells, size}
  localparam integer HoldW = 1 + RSF_EPOCH_W + RSF_WIN_W + RSF_ROB_AW + 2 * CountW;

  // Walk {addr, next addr, cells left, issued, next ok, link read, reads in flight, bad}
  localparam integer WaitW = 3;
  localparam integer WalkW = 2 * RSF_ROB_AW + CountW + 3 + WaitW + 1;

  // Read tags, one per read in flight, set for a check read
  localparam integer TagDepth = 4;
  localparam integer TagCntW = 3;

  wire [  RSF_FSM_W-1:0] state_q;
  reg  [  RSF_FSM_W-1:0] state_d;
  wire [      HoldW-1:0] hold_q;
  reg  [      HoldW-1:0] hold_d;
  wire [      WalkW-1:0] walk_q;
  reg  [      WalkW-1:0] walk_d;
  wire                   hold_drop;
  wire [RSF_EPOCH_W-1:0] hold_epoch;
  wire [  RSF_WIN_W-1:0] hold_win;
  wire [ RSF_ROB_AW-1:0] hold_head;
  wire [     CountW-1:0] hold_cells;
  wire [ RSF_SIZE_W-1:0] hold_size;
  wire [ RSF_ROB_AW-1:0] cur_addr;
  wire [ RSF_ROB_AW-1:0] next_addr;
  wire [     CountW-1:0] cur_left;
  wire                   issued;
  wire                   next_ok;
  wire                   link_rd_q;
  wire [      WaitW-1:0] wait_q;
  wire                   bad_q;
  reg                    walking;
  reg                    done;
  reg                    fsm_bad;
  reg                    take_next;
  reg                    verdict_bad;
  reg                    verdict_set;
  wire                   idle;
  wire                   cur_last;
  wire                   next_known;
  wire [ RSF_ROB_AW-1:0] next_now;
  wire                   check_rd;
  wire                   check_take;
  wire                   issued_now;
  wire                   advance;
  wire [      WaitW-1:0] wait_next;
  wire                   bad_next;
  wire                   verdict_q;
  wire                   check_ret;
  wire [            4:0] ctl_err;

  // Read port
  wire                   pend_q;
  wire                   pend_check_q;
  wire                   pick_check;
  wire                   rd_take;
  wire                   tag_head;
  wire                   tag_empty;
  wire                   tag_full;
  wire [    TagCntW-1:0] tag_count;
  wire                   tag_err;

  assign {hold_drop, hold_epoch, hold_win, hold_head, hold_cells, hold_size} = hold_q;
  assign {cur_addr, next_addr, cur_left, issued, next_ok, link_rd_q, wait_q, bad_q} = walk_q;

  // Walk, one cell every two cycles when the ports are free
  assign cur_last = cur_left == OneCell;
  assign next_known = next_ok | link_rd_q;
  assign next_now = link_rd_q ? link_next : next_addr;
  assign check_link_rd = walking & ~cur_last & ~next_ok & ~link_rd_q;
  assign check_link_addr = cur_addr;
  assign check_rd = walking & ~issued;
  assign issued_now = issued | check_take;
  assign advance = walking & issued_now & next_known;

  // Results of the check reads
  assign check_ret = rob_rd_valid & tag_head;
  assign slot_fill = rob_rd_valid & ~tag_head;
  assign wait_next = wait_q + {{(WaitW - 1) {1'b0}}, check_take} -
      {{(WaitW - 1) {1'b0}}, check_ret};
  assign bad_next = bad_q | (check_ret & rob_rd_uncorr);

  assign idle = (state_q == RSF_FSM_S0) | ((state_q == RSF_FSM_S2) & ready_take);

  always @* begin
    state_d     = state_q;
    hold_d      = hold_q;
    walk_d      = {cur_addr, next_now, cur_left, issued_now, next_known, 1'b0, wait_next, bad_next};
    walking     = 1'b0;
    done        = 1'b0;
    fsm_bad     = 1'b0;
    take_next   = 1'b0;
    verdict_bad = 1'b0;
    verdict_set = 1'b0;
    case (state_q)
      RSF_FSM_S0: begin
      end
      RSF_FSM_S1: begin
        walking = 1'b1;
      end
      RSF_FSM_S2: begin
        done = 1'b1;
        if (ready_take) begin
          state_d = RSF_FSM_S0;
        end
      end
      default: begin
        fsm_bad = 1'b1;
      end
    endcase

    if (walking) begin
      walk_d = {
        cur_addr, next_now, cur_left, issued_now, next_known, check_link_go, wait_next, bad_next
      };
      if (advance) begin
        walk_d = {next_now, next_now, cur_left - 1'b1, 3'b000, wait_next, bad_next};
      end
      // The verdict waits for the last check read to come back
      if (cur_last && issued && wait_next == {WaitW{1'b0}}) begin
        state_d     = RSF_FSM_S2;
        verdict_set = 1'b1;
        verdict_bad = bad_next;
      end
    end

    // A packet is taken from the queue as soon as the last one is handed on
    if (idle && head_valid) begin
      take_next = 1'b1;
      hold_d = {head_drop, head_epoch, head_win, head_addr, head_cells, head_size};
      walk_d = {head_addr, head_addr, head_cells, 3'b000, wait_next, 1'b0};
      if (head_drop || head_cells == OneCell) begin
        state_d = RSF_FSM_S2;
      end else begin
        state_d = RSF_FSM_S1;
      end
    end

    if (link_bad) begin
      state_d = RSF_FSM_S3;
    end
  end

  assign pop = take_next;

  rsf_preg #(
      .WIDTH      (RSF_FSM_W),
      .RESET_VALUE(RSF_FSM_S0)
  ) u_state (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (state_d),
      .q    (state_q),
      .err  (ctl_err[0])
  );

  rsf_preg #(
      .WIDTH(HoldW)
  ) u_hold (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (hold_d),
      .q    (hold_q),
      .err  (ctl_err[1])
  );

  rsf_preg #(
      .WIDTH(WalkW)
  ) u_walk (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (walk_d),
      .q    (walk_q),
      .err  (ctl_err[2])
  );

  // The verdict of a one-cell or dropped packet is clean, the slots catch a bad single cell
  rsf_preg #(
      .WIDTH(1)
  ) u_verdict (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (verdict_set | take_next),
      .d    (verdict_bad),
      .q    (verdict_q),
      .err  (ctl_err[3])
  );

  // Read port, a request that waits keeps the port until it is taken
  assign pick_check = pend_q ? pend_check_q : ~fetch_rd_valid;
  assign rsm_rd_valid = fetch_rd_valid | check_rd;
  assign rsm_rd_addr = pick_check ? cur_addr : fetch_rd_addr;
  assign rd_take = rsm_rd_valid & rob_rd_ready;
  assign fetch_rd_go = fetch_rd_valid & ~pick_check & rob_rd_ready;
  assign check_take = check_rd & pick_check & rob_rd_ready;

  rsf_preg #(
      .WIDTH(2)
  ) u_pend (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({rsm_rd_valid & ~rob_rd_ready, pick_check}),
      .q    ({pend_q, pend_check_q}),
      .err  (ctl_err[4])
  );

  rsf_fifo #(
      .WIDTH(1),
      .DEPTH(TagDepth),
      .CNT_W(TagCntW)
  ) u_tags (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .push (rd_take),
      .wdata(pick_check),
      .pop  (rob_rd_valid),
      .rdata(tag_head),
      .full (tag_full),
      .empty(tag_empty),
      .count(tag_count),
      .err  (tag_err)
  );

  // Held packet to the fetch engine
  assign ready_valid = done;
  assign ready_drop  = hold_drop;
  assign ready_bad   = verdict_q;
  assign ready_epoch = hold_epoch;
  assign ready_win   = hold_win;
  assign ready_addr  = hold_head;
  assign ready_cells = hold_cells;
  assign ready_size  = hold_size;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bits = ^{tag_count, tag_empty, tag_full};
  /* verilator lint_on UNUSEDSIGNAL */

  assign fsm_err = fsm_bad;
  assign chk_parity = (|ctl_err) | tag_err;

endmodule
