// Request arbiter of the source pipeline. A packet go from spr always wins,
// so its answer comes exactly four cycles after the request. Then come the
// scan, VOQ updates from their queue, peer unsyncs, control cells and the
// refresh. A control cell takes one slot for all its grant lanes. VOQ updates
// and control cells take turns, and upd_ready holds the flush walk of rsf_ing
// while a cell waits or updates queue up.
module rsf_crd_src_arb (
    clk,
    rst_n,
    lat,
    clear,
    ing_voq_upd_valid,
    ing_voq_upd_voq,
    ing_voq_upd_cells,
    ing_voq_upd_head_len,
    ing_voq_upd_head_sched,
    ing_voq_upd_head_new,
    ing_voq_upd_next_len,
    ing_voq_upd_flush_sop,
    ing_overflow,
    spr_go_valid,
    spr_go_voq,
    lane_valid,
    lane_peer,
    lane_bits,
    lane_done,
    unsync_mask,
    refresh_turn,
    refresh_idx,
    scan_active,
    scan_init,
    idle_slot,
    s0_d,
    upd_ready,
    parity_err
);

  // The shared include files hold constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  `include "rsf_cell.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Grant lane: {valid, resync, epoch, limit}
  localparam integer GntW = 2 + RSF_EPOCH_W + RSF_SEQ_W;

  // VOQ update: {head_new, next_len, head_sched, head_len, cells}, and the
  // payload carries the flush SOP flag just above it
  localparam integer IngW = 2 + 2 * RSF_SIZE_W + RSF_VOQ_CNT_W;

  // The payload is a VOQ update or the four grant lanes of a control cell,
  // which are the wider.
  localparam integer PayloadW = RSF_NUM_CLASSES * GntW;
  localparam integer ArgW = RSF_CLASS_W + PayloadW;

  // same codes as in rsf_crd_src
  localparam [2:0] OpInit = 3'd0;
  localparam [2:0] OpGo = 3'd1;
  localparam [2:0] OpIng = 3'd2;
  localparam [2:0] OpGrant = 3'd3;
  localparam [2:0] OpUnsync = 3'd4;
  localparam [2:0] OpClear = 3'd5;
  localparam [2:0] OpRefresh = 3'd6;

  // request: {valid, op, peer, class, payload}
  localparam integer ReqStageW = 1 + 3 + RSF_EP_W + ArgW;

  // update queue levels
  localparam [4:0] IngUrgent = 5'd8;
  localparam [4:0] IngWalkMax = 5'd1;

  input wire clk;
  input wire rst_n;
  input wire lat;
  input wire clear;
  input wire ing_voq_upd_valid;
  input wire [RSF_VOQ_W-1:0] ing_voq_upd_voq;
  input wire [RSF_VOQ_CNT_W-1:0] ing_voq_upd_cells;
  input wire [RSF_SIZE_W-1:0] ing_voq_upd_head_len;
  input wire ing_voq_upd_head_sched;
  input wire ing_voq_upd_head_new;
  input wire [RSF_SIZE_W-1:0] ing_voq_upd_next_len;
  input wire ing_voq_upd_flush_sop;
  output wire ing_overflow;
  input wire spr_go_valid;
  input wire [RSF_VOQ_W-1:0] spr_go_voq;
  input wire lane_valid;
  input wire [RSF_EP_W-1:0] lane_peer;
  input wire [RSF_NUM_CLASSES*GntW-1:0] lane_bits;
  output wire lane_done;
  input wire [RSF_NUM_EP-1:0] unsync_mask;
  input wire refresh_turn;
  input wire [RSF_EP_W-1:0] refresh_idx;
  output wire scan_active;
  output wire scan_init;
  output reg idle_slot;
  output reg [ReqStageW-1:0] s0_d;
  output wire upd_ready;
  output wire parity_err;

  wire                   ing_empty;
  wire                   ing_full;
  wire [       IngW-1:0] ing_head;
  wire                   ing_flush_sop;
  wire [  RSF_VOQ_W-1:0] ing_voq;
  wire [            4:0] ing_count;
  wire                   ing_turn_q;
  wire                   ing_first;
  wire                   ing_pop;
  wire [  RSF_VOQ_W-1:0] scan_idx;
  wire                   unsync_active;
  wire [  RSF_VOQ_W-1:0] unsync_idx;
  reg                    lane_any;
  wire                   lane_ready;
  reg                    take_go;
  reg                    take_scan;
  reg                    take_ing;
  reg                    take_unsync;
  reg                    take_lane;
  reg                    take_refresh;
  wire [            3:0] reg_err;

  // Outputs of shared primitives we do not need here
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   unused_forget;
  wire                   unused_lane_ready;
  wire [RSF_CLASS_W-1:0] unused_lane_pick;
  wire [       GntW-1:0] unused_lane_sel;
  wire                   unused_lane_done;
  /* verilator lint_on UNUSEDSIGNAL */

  // VOQ updates wait here while a go or the scan after reset holds the
  // pipeline. Sixteen entries cover that scan at one packet per 4 cycles.
  rsf_fifo #(
      .WIDTH(1 + IngW + RSF_VOQ_W),
      .DEPTH(16),
      .CNT_W(5)
  ) u_ing_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .lat(lat),
      .push(ing_voq_upd_valid),
      .wdata({
        ing_voq_upd_flush_sop,
        ing_voq_upd_head_new,
        ing_voq_upd_next_len,
        ing_voq_upd_head_sched,
        ing_voq_upd_head_len,
        ing_voq_upd_cells,
        ing_voq_upd_voq
      }),
      .pop(ing_pop),
      .rdata({ing_flush_sop, ing_head, ing_voq}),
      .full(ing_full),
      .empty(ing_empty),
      .count(ing_count),
      .err(reg_err[0])
  );

  assign ing_overflow = ing_voq_upd_valid && ing_full;

  // The feed gives only the scan and the unsyncs here, because this pipeline
  // takes the lanes of a control cell together.
  rsf_crd_feed #(
      .LANE_W(GntW)
  ) u_feed (
      .clk          (clk),
      .rst_n        (rst_n),
      .lat          (lat),
      .clear        (clear),
      .unsync_mask  (unsync_mask),
      .forget_mask  ({RSF_NUM_EP{1'b0}}),
      .lane_valid   (1'b0),
      .lane_bits    ({(RSF_NUM_CLASSES * GntW) {1'b0}}),
      .take_scan    (take_scan),
      .take_unsync  (take_unsync),
      .take_lane    (1'b0),
      .scan_active  (scan_active),
      .scan_init    (scan_init),
      .scan_idx     (scan_idx),
      .unsync_active(unsync_active),
      .unsync_idx   (unsync_idx),
      .unsync_forget(unused_forget),
      .lane_ready   (unused_lane_ready),
      .lane_pick    (unused_lane_pick),
      .lane_sel     (unused_lane_sel),
      .lane_done    (unused_lane_done),
      .parity_err   (reg_err[1])
  );

  // A cell whose lanes are all empty is released without a slot.
  always @* begin : p_lane_any
    integer k;
    lane_any = 1'b0;
    for (k = 0; k < RSF_NUM_CLASSES; k = k + 1) begin
      lane_any = lane_any | lane_bits[k*GntW+GntW-1];
    end
  end

  assign lane_ready = lane_valid && lane_any;
  assign lane_done  = lane_valid && (!lane_any || take_lane);

  // VOQ updates take turns with the control cells. They go first once their
  // queue is half full, because pops and appends in rsf_ing do not wait,
  // but only an overload of those gets the queue that far.
  assign ing_first  = !lane_ready || ing_turn_q || (ing_count >= IngUrgent);

  rsf_preg #(
      .WIDTH(1)
  ) u_ing_turn (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (lane_ready && !ing_empty && (take_ing || take_lane)),
      .d    (take_lane),
      .q    (ing_turn_q),
      .err  (reg_err[2])
  );

  // arbiter, the go first so that its answer has a fixed latency
  always @* begin
    take_go = spr_go_valid;
    take_scan = !take_go && scan_active && (scan_init || ing_empty);
    take_ing = !take_go && !take_scan && !ing_empty && ing_first;
    take_unsync = !take_go && !take_scan && !take_ing && unsync_active;
    take_lane    = !take_go && !take_scan && !take_ing && !take_unsync &&
                   lane_ready;
    idle_slot = !take_go && !take_scan && !take_ing && !take_unsync && !take_lane;
    take_refresh = idle_slot && refresh_turn;
    s0_d = {ReqStageW{1'b0}};
    if (take_go) begin
      s0_d = {1'b1, OpGo, spr_go_voq, {PayloadW{1'b0}}};
    end else if (take_scan) begin
      s0_d = {1'b1, scan_init ? OpInit : OpClear, scan_idx, {PayloadW{1'b0}}};
    end else if (take_ing) begin
      s0_d = {1'b1, OpIng, ing_voq, {(PayloadW - IngW - 1) {1'b0}}, ing_flush_sop, ing_head};
    end else if (take_unsync) begin
      s0_d = {1'b1, OpUnsync, unsync_idx, {PayloadW{1'b0}}};
    end else if (take_lane) begin
      s0_d = {1'b1, OpGrant, lane_peer, {RSF_CLASS_W{1'b0}}, lane_bits};
    end else if (take_refresh) begin
      s0_d = {1'b1, OpRefresh, refresh_idx, {ArgW{1'b0}}};
    end else begin
      s0_d = {ReqStageW{1'b0}};
    end
  end

  assign ing_pop = take_ing;

  // Flush steps of rsf_ing may wait, so they get only the slots that no
  // control cell and no other update needs. The ready is registered, so up to two steps
  // are still on their way when it falls.
  rsf_preg #(
      .WIDTH(1)
  ) u_upd_ready (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (!lane_ready && (ing_count <= IngWalkMax)),
      .q    (upd_ready),
      .err  (reg_err[3])
  );

  assign parity_err = |reg_err;

endmodule
