// Fetch engine of the credit classes.
// The engine takes a checked packet from the check walk and follows its
// chain through the link RAM. A clean packet is read cell by cell into the
// output slots, one cell ahead of the beats. A dropped packet, or one the
// check found an uncorrectable cell in, is walked only to free its cells, and
// that walk waits for the slots to drain so the frees stay in order.
module rsf_rsm_fetch (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       ready_valid,
    input  wire       ready_drop,
    input  wire       ready_bad,
    input  wire [2:0] ready_epoch,
    input  wire [5:0] ready_win,
    input  wire [8:0] ready_addr,
    input  wire [5:0] ready_cells,
    input  wire [5:0] ready_size,
    output wire       ready_take,
    output wire       fetch_link_rd,
    output wire [8:0] fetch_link_addr,
    input  wire [8:0] link_next,
    input  wire       link_bad,
    output wire       fetch_rd_valid,
    output wire [8:0] fetch_rd_addr,
    input  wire       fetch_rd_go,
    input  wire       slot_free,
    input  wire       out_idle,
    output wire       slot_take,
    output wire [2:0] take_epoch,
    output wire [5:0] take_win,
    output wire [8:0] take_addr,
    output wire       take_first,
    output wire       take_last,
    output wire [5:0] take_size,
    output wire       drop_free,
    output wire [8:0] drop_addr,
    output wire [5:0] drop_win,
    output wire [2:0] drop_epoch,
    output wire       drop_uncorr,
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

  // Walk {epoch, win, addr, next addr, cells left, size, first, issued, next ok, link read}
  localparam integer FetchW = RSF_EPOCH_W + RSF_WIN_W + 2 * RSF_ROB_AW + CountW + RSF_SIZE_W + 4;

  wire [  RSF_FSM_W-1:0] fetch_state_q;
  reg  [  RSF_FSM_W-1:0] fetch_state_d;
  wire [     FetchW-1:0] fetch_q;
  reg  [     FetchW-1:0] fetch_d;
  wire [RSF_EPOCH_W-1:0] cur_epoch;
  wire [  RSF_WIN_W-1:0] cur_win;
  wire [ RSF_ROB_AW-1:0] cur_addr;
  wire [ RSF_ROB_AW-1:0] next_addr;
  wire [     CountW-1:0] cur_left;
  wire [ RSF_SIZE_W-1:0] cur_size;
  wire                   cur_first;
  wire                   issued;
  wire                   next_ok;
  wire                   link_rd_q;
  reg                    fetch_send;
  reg                    fetch_drop;
  reg                    fetch_start;
  reg                    fetch_fsm_err;
  reg                    bad_start;
  wire                   walking;
  wire                   cur_last;
  wire                   link_rd;
  wire                   next_known;
  wire [ RSF_ROB_AW-1:0] next_now;
  wire                   issued_now;
  wire                   advance;
  wire [            1:0] ctl_err;

  // Walk over the chain, one cell every two cycles
  assign {cur_epoch, cur_win, cur_addr, next_addr, cur_left, cur_size, cur_first, issued, next_ok,
          link_rd_q} = fetch_q;
  assign walking = fetch_send | fetch_drop;
  assign cur_last = cur_left == OneCell;
  assign link_rd = walking & ~cur_last & ~next_ok & ~link_rd_q;
  assign next_known = next_ok | link_rd_q;
  assign next_now = link_rd_q ? link_next : next_addr;

  assign fetch_rd_valid = fetch_send & ~issued & slot_free;
  assign fetch_rd_addr = cur_addr;
  assign slot_take = fetch_rd_go;
  assign issued_now = issued | slot_take;
  assign drop_free = fetch_drop & (cur_last | next_known);
  assign advance = next_known & (fetch_drop | (fetch_send & issued_now));

  always @* begin
    fetch_state_d = fetch_state_q;
    fetch_d       = fetch_q;
    fetch_send    = 1'b0;
    fetch_drop    = 1'b0;
    fetch_start   = 1'b0;
    fetch_fsm_err = 1'b0;
    bad_start     = 1'b0;
    case (fetch_state_q)
      RSF_FSM_S0: begin
        // A drop waits for the slots to drain, so frees stay in order
        if (ready_valid && (!(ready_drop || ready_bad) || out_idle)) begin
          fetch_start = 1'b1;
          bad_start = ready_bad & ~ready_drop;
          fetch_state_d = (ready_drop || ready_bad) ? RSF_FSM_S2 : RSF_FSM_S1;
          fetch_d = {
            ready_epoch,
            ready_win,
            ready_addr,
            {RSF_ROB_AW{1'b0}},
            ready_cells,
            ready_size,
            1'b1,
            1'b0,
            1'b0,
            1'b0
          };
        end
      end
      RSF_FSM_S1: begin
        fetch_send = 1'b1;
      end
      RSF_FSM_S2: begin
        fetch_drop = 1'b1;
      end
      default: begin
        fetch_fsm_err = 1'b1;
      end
    endcase

    if (walking) begin
      if ((slot_take && cur_last) || (drop_free && cur_last)) begin
        fetch_state_d = RSF_FSM_S0;
      end
      if (advance) begin
        fetch_d = {cur_epoch, cur_win, next_now, next_now, cur_left - 1'b1, cur_size, 4'b0000};
      end else begin
        fetch_d = {
          cur_epoch,
          cur_win,
          cur_addr,
          next_now,
          cur_left,
          cur_size,
          cur_first & ~slot_take,
          issued_now,
          next_known,
          link_rd
        };
      end
    end

    // A broken chain cannot be followed, so the engine stops in its error state
    if (link_bad) begin
      fetch_state_d = RSF_FSM_S3;
    end
  end

  assign ready_take = fetch_start;

  rsf_preg #(
      .WIDTH      (RSF_FSM_W),
      .RESET_VALUE(RSF_FSM_S0)
  ) u_fetch_state (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (fetch_state_d),
      .q    (fetch_state_q),
      .err  (ctl_err[0])
  );

  rsf_preg #(
      .WIDTH(FetchW)
  ) u_fetch (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (fetch_d),
      .q    (fetch_q),
      .err  (ctl_err[1])
  );

  // Link read, read into a slot and frees of a dropped packet
  assign fetch_link_rd = link_rd;
  assign fetch_link_addr = cur_addr;
  assign take_epoch = cur_epoch;
  assign take_win = cur_win;
  assign take_addr = cur_addr;
  assign take_first = cur_first;
  assign take_last = cur_last;
  assign take_size = cur_size;
  assign drop_addr = cur_addr;
  assign drop_win = cur_win;
  assign drop_epoch = cur_epoch;
  assign drop_uncorr = bad_start;

  assign fsm_err = fetch_fsm_err;
  assign chk_parity = |ctl_err;

endmodule
