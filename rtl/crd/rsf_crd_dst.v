// Destination side of the credit protocol, one window word per (source,
// class) in two tables read and written together. The pipeline has the same
// four stages as the source side and serves request lanes, frees from rob,
// sync retries, peer unsyncs, scheduler visits and the reclaim and refresh
// scans. All credit accounting happens in the compute stage, so the reserved
// sum and the single outstanding sync never race.
module rsf_crd_dst (
    clk,
    rst_n,
    lat,
    tv_req,
    run,
    clear,
    csr_class_mode,
    csr_quantum,
    csr_sched_part,
    rob_free_valid,
    rob_free_win,
    rob_free_seq,
    rob_free_epoch,
    rob_drain_cells,
    rob_sync_ack_valid,
    lane_valid,
    lane_peer,
    lane_bits,
    lane_done,
    unsync_mask,
    forget_mask,
    pick_valid,
    pick_win,
    pick_cont,
    pick_take,
    push_valid,
    push_win,
    push_keep,
    push_visit,
    visit_done,
    visit_win,
    visit_gc,
    turn_free,
    visit_blocked,
    grant_cells,
    completion,
    starve_see,
    tokens,
    reclaim_fire,
    reclaim_all,
    tx_rd_en,
    tx_rd_addr,
    tx_rd_data,
    trigger_valid,
    trigger_peer,
    crd_win_upd_valid,
    crd_win_upd_win,
    crd_win_upd_limit,
    crd_win_upd_src_next,
    crd_win_upd_synced,
    crd_sync_valid,
    crd_sync_win,
    crd_sync_seq,
    crd_sync_epoch,
    resync_evt,
    free_overflow,
    parity_err,
    tvec_err,
    ecc1_err,
    ecc2_err
);

  // The shared include files hold constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  `include "rsf_cell.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DeficitW = 10;
  localparam integer ResW = 10;
  localparam integer GrantW = 7;

  // Window word, grant table in the low bits
  localparam integer GrantWordW = 48;
  localparam integer WordW = GrantWordW + 41;

  // Request lane: {valid, sync, epoch, backlog, next, end}
  localparam integer LaneW = 2 + RSF_EPOCH_W + 3 * RSF_SEQ_W;

  // Grant lane for the message block: {valid, resync, epoch, limit}
  localparam integer GntW = 2 + RSF_EPOCH_W + RSF_SEQ_W;

  localparam integer ArgW = LaneW;
  localparam integer ReqStageW = 1 + 3 + RSF_WIN_W + ArgW;
  localparam integer HistW = 1 + RSF_WIN_W + WordW;

  input wire clk;
  input wire rst_n;
  input wire lat;
  input wire tv_req;
  input wire run;
  input wire clear;
  input wire [RSF_NUM_CLASSES*RSF_MODE_W-1:0] csr_class_mode;
  input wire [RSF_NUM_CLASSES*RSF_QUANTUM_W-1:0] csr_quantum;
  input wire [RSF_PART_W-1:0] csr_sched_part;
  input wire rob_free_valid;
  input wire [RSF_WIN_W-1:0] rob_free_win;
  input wire [RSF_SEQ_W-1:0] rob_free_seq;
  input wire [RSF_EPOCH_W-1:0] rob_free_epoch;
  input wire [RSF_HELD_W-1:0] rob_drain_cells;
  input wire rob_sync_ack_valid;
  input wire lane_valid;
  input wire [RSF_EP_W-1:0] lane_peer;
  input wire [RSF_NUM_CLASSES*LaneW-1:0] lane_bits;
  output wire lane_done;
  input wire [RSF_NUM_EP-1:0] unsync_mask;
  input wire [RSF_NUM_EP-1:0] forget_mask;
  input wire pick_valid;
  input wire [RSF_WIN_W-1:0] pick_win;
  input wire pick_cont;
  output wire pick_take;
  output wire push_valid;
  output wire [RSF_WIN_W-1:0] push_win;
  output wire push_keep;
  output wire push_visit;
  output wire visit_done;
  output wire [RSF_WIN_W-1:0] visit_win;
  output wire visit_gc;
  input wire turn_free;
  output wire visit_blocked;
  output wire [GrantW-1:0] grant_cells;
  output wire completion;
  output wire starve_see;
  input wire [GrantW-1:0] tokens;
  input wire reclaim_fire;
  input wire reclaim_all;
  input wire tx_rd_en;
  input wire [RSF_WIN_W-1:0] tx_rd_addr;
  output wire [GntW-1:0] tx_rd_data;
  output wire trigger_valid;
  output wire [RSF_EP_W-1:0] trigger_peer;
  output wire crd_win_upd_valid;
  output wire [RSF_WIN_W-1:0] crd_win_upd_win;
  output wire [RSF_SEQ_W-1:0] crd_win_upd_limit;
  output wire [RSF_SEQ_W-1:0] crd_win_upd_src_next;
  output wire crd_win_upd_synced;
  output wire crd_sync_valid;
  output wire [RSF_WIN_W-1:0] crd_sync_win;
  output wire [RSF_SEQ_W-1:0] crd_sync_seq;
  output wire [RSF_EPOCH_W-1:0] crd_sync_epoch;
  output wire resync_evt;
  output wire free_overflow;
  output wire parity_err;
  output wire tvec_err;
  output wire ecc1_err;
  output wire ecc2_err;

  // Arbiter
  wire                     scan_active;
  wire                     scan_init;
  wire                     idle_slot;
  wire                     refresh_turn;
  wire [    RSF_WIN_W-1:0] refresh_idx;
  wire [    ReqStageW-1:0] s0_d;

  // Pipeline
  wire [    ReqStageW-1:0] s2_q;
  wire [              1:0] ecc_q;

  // Compute
  wire                     s2_valid;
  wire [              2:0] s2_op;
  wire [    RSF_WIN_W-1:0] s2_idx;
  wire [         ArgW-1:0] s2_arg;
  wire [        WordW-1:0] s2_cur;
  wire [        WordW-1:0] s2_new;
  wire                     s2_upd;
  wire [    RSF_SEQ_W-1:0] cur_limit;
  wire [    RSF_SEQ_W-1:0] cur_freed;
  wire [    RSF_SEQ_W-1:0] cur_end;
  wire [    RSF_SEQ_W-1:0] cur_next;
  wire [    RSF_SEQ_W-1:0] cur_backlog;
  wire [     DeficitW-1:0] cur_deficit;
  wire [   RSF_MODE_W-1:0] s2_mode;
  wire                     s2_gc;
  wire [RSF_QUANTUM_W-1:0] quantum;
  wire [         ResW-1:0] sync_held;
  wire                     grant_check;
  wire                     visit_ok;
  wire [       GrantW-1:0] visit_cells;
  wire                     visit_completion;
  wire [     DeficitW-1:0] visit_deficit;
  wire                     visit_demand;
  wire                     visit_keep;
  wire                     visit_starve;
  wire                     visit_room_short;
  wire                     cur_demand;
  wire                     retry_mark;
  wire                     retry_seen;
  wire                     sync_start;
  wire [    RSF_SEQ_W-1:0] sync_seq;
  wire [  RSF_EPOCH_W-1:0] sync_epoch_rob;
  wire                     s2_trigger;
  wire                     s2_push;
  wire                     s2_resync;
  wire [         ResW-1:0] res_release;
  wire [         ResW-1:0] res_add;

  // Credit space
  wire [         ResW-1:0] room;
  wire                     sync_busy;

  // Write-back
  wire [        HistW-1:0] s3_q;
  wire [              1:0] s3_side_q;
  wire [    RSF_WIN_W-1:0] s3_idx;
  wire [        WordW-1:0] s3_word;
  wire [         GntW-1:0] s3_lane;
  wire [     RSF_EP_W+1:0] event_q;
  wire [     RSF_EP_W+1:0] event_d;
  wire                     parity_event_err;

  wire [              1:0] tx_ecc_q;

  // Read only by the bound checker and the testbenches
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    ReqStageW-1:0] s0_q;
  wire [    ReqStageW-1:0] s1_q;
  wire [         ResW-1:0] reserved_q;
  wire [              1:0] ram_double;
  wire                     s3_write;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [              4:0] reg_err;
  wire [              1:0] cmp_err;

  rsf_crd_dst_arb u_arb (
      .clk           (clk),
      .rst_n         (rst_n),
      .lat           (lat),
      .clear         (clear),
      .unsync_mask   (unsync_mask),
      .forget_mask   (forget_mask),
      .lane_valid    (lane_valid),
      .lane_peer     (lane_peer),
      .lane_bits     (lane_bits),
      .lane_done     (lane_done),
      .rob_free_valid(rob_free_valid),
      .rob_free_win  (rob_free_win),
      .rob_free_seq  (rob_free_seq),
      .rob_free_epoch(rob_free_epoch),
      .free_overflow (free_overflow),
      .reclaim_fire  (reclaim_fire),
      .reclaim_all   (reclaim_all),
      .pick_valid    (pick_valid),
      .pick_win      (pick_win),
      .pick_cont     (pick_cont),
      .pick_take     (pick_take),
      .sync_busy     (sync_busy),
      .refresh_turn  (refresh_turn),
      .refresh_idx   (refresh_idx),
      .retry_mark    (retry_mark),
      .retry_mark_win(s2_idx),
      .retry_seen    (retry_seen),
      .scan_active   (scan_active),
      .scan_init     (scan_init),
      .idle_slot     (idle_slot),
      .s0_d          (s0_d),
      .parity_err    (reg_err[0])
  );

  // window tables
  assign s2_valid = s2_q[ReqStageW-1];
  assign s2_op = s2_q[ReqStageW-2-:3];
  assign s2_idx = s2_q[ArgW+:RSF_WIN_W];
  assign s2_arg = s2_q[ArgW-1:0];


  rsf_crd_table #(
      .IDX_W (RSF_WIN_W),
      .ARG_W (ArgW),
      .WORD_W(WordW),
      .LOW_W (GrantWordW),
      .SIDE_W(2)
  ) u_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .lat         (lat),
      .req_d       (s0_d),
      .idle        (idle_slot),
      .init_scan   (scan_active && scan_init),
      .s0_q        (s0_q),
      .s1_q        (s1_q),
      .s2_q        (s2_q),
      .refresh_turn(refresh_turn),
      .refresh_idx (refresh_idx),
      .cur_word    (s2_cur),
      .wr_en       (s2_valid),
      .wr_word     (s2_new),
      .side_d      ({s2_valid, s2_upd}),
      .side_q      (s3_side_q),
      .s3_q        (s3_q),
      .ram_double  (ram_double),
      .ecc_q       (ecc_q),
      .parity_err  (reg_err[1])
  );

  assign s2_mode = csr_class_mode[s2_idx[RSF_CLASS_W-1:0]*RSF_MODE_W+:RSF_MODE_W];
  assign s2_gc   = (s2_mode == RSF_MODE_GC);
  assign quantum = csr_quantum[s2_idx[RSF_CLASS_W-1:0]*RSF_QUANTUM_W+:RSF_QUANTUM_W];

  rsf_crd_dst_word u_word (
      .clk             (clk),
      .rst_n           (rst_n),
      .lat             (lat),
      .tv_req          (tv_req),
      .run             (run),
      .s2_valid        (s2_valid),
      .s2_op           (s2_op),
      .s2_arg          (s2_arg),
      .s2_cur          (s2_cur),
      .s2_gc           (s2_gc),
      .sync_busy       (sync_busy),
      .visit_cells     (visit_cells),
      .visit_completion(visit_completion),
      .visit_deficit   (visit_deficit),
      .visit_demand    (visit_demand),
      .cur_demand      (cur_demand),
      .s2_new          (s2_new),
      .s2_upd          (s2_upd),
      .cur_limit       (cur_limit),
      .cur_freed       (cur_freed),
      .cur_end         (cur_end),
      .cur_next        (cur_next),
      .cur_backlog     (cur_backlog),
      .cur_deficit     (cur_deficit),
      .visit_ok        (visit_ok),
      .visit_done      (visit_done),
      .grant_check     (grant_check),
      .sync_start      (sync_start),
      .sync_seq        (sync_seq),
      .sync_epoch_rob  (sync_epoch_rob),
      .sync_held       (sync_held),
      .res_add         (res_add),
      .res_release     (res_release),
      .retry_mark      (retry_mark),
      .retry_seen      (retry_seen),
      .s2_trigger      (s2_trigger),
      .s2_push         (s2_push),
      .s2_resync       (s2_resync),
      .s3_word         (s3_word),
      .upd_limit       (crd_win_upd_limit),
      .upd_next        (crd_win_upd_src_next),
      .upd_synced      (crd_win_upd_synced),
      .s3_lane         (s3_lane),
      .tvec_err        (cmp_err[0])
  );

  rsf_crd_grant u_grant (
      .clk        (clk),
      .rst_n      (rst_n),
      .lat        (lat),
      .tv_req     (tv_req),
      .check      (grant_check),
      .visit      (visit_ok),
      .cont       (s2_arg[0]),
      .turn_free  (turn_free),
      .limit      (cur_limit),
      .freed      (cur_freed),
      .pkt_end    (cur_end),
      .next_seq   (cur_next),
      .backlog    (cur_backlog),
      .deficit    (cur_deficit),
      .quantum    (quantum),
      .room       (room),
      .tokens     (tokens),
      .grant_cells(visit_cells),
      .completion (visit_completion),
      .deficit_new(visit_deficit),
      .demand_left(visit_demand),
      .keep       (visit_keep),
      .starve_see (visit_starve),
      .room_short (visit_room_short),
      .demand     (cur_demand),
      .tvec_err   (cmp_err[1])
  );

  // Reserved space is the sum of limit - freed over the windows.
  rsf_crd_space u_space (
      .clk               (clk),
      .rst_n             (rst_n),
      .lat               (lat),
      .clear             (clear),
      .csr_sched_part    (csr_sched_part),
      .rob_drain_cells   (rob_drain_cells),
      .rob_sync_ack_valid(rob_sync_ack_valid),
      .res_add           (res_add),
      .res_release       (res_release),
      .sync_start        (sync_start),
      .sync_win          (s2_idx),
      .sync_held         (sync_held),
      .sync_seq          (sync_seq),
      .sync_epoch        (sync_epoch_rob),
      .room              (room),
      .sync_busy         (sync_busy),
      .reserved_q        (reserved_q),
      .crd_sync_valid    (crd_sync_valid),
      .crd_sync_win      (crd_sync_win),
      .crd_sync_seq      (crd_sync_seq),
      .crd_sync_epoch    (crd_sync_epoch),
      .parity_err        (reg_err[2])
  );

  // The push back onto the active list leaves a flop because it is decided
  // late in s2 and the list write behind it is long. The window stays off
  // the list for one more cycle, which only delays its next visit.
  // {push, keep the turn, visit, window}
  rsf_preg #(
      .WIDTH(RSF_WIN_W + 3)
  ) u_push (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({s2_push, visit_keep, visit_done, s2_idx}),
      .q    ({push_valid, push_keep, push_visit, push_win}),
      .err  (reg_err[4])
  );

  // the rest of the scheduler feedback, straight from the compute stage
  assign visit_gc  = s2_gc;
  assign visit_win = s2_idx;
  // Only a window or space block lets a BE window go next. A GC window short
  // of tokens or deficit keeps its turn.
  assign visit_blocked = visit_demand && (visit_cells == {GrantW{1'b0}}) && visit_room_short;
  assign grant_cells = visit_cells;
  assign completion = visit_completion;
  assign starve_see = visit_starve;

  assign s3_write = s3_q[HistW-1];
  assign s3_idx = s3_q[WordW+:RSF_WIN_W];
  assign s3_word = s3_q[WordW-1:0];

  // window update toward rob, from the write-back flops
  assign crd_win_upd_valid = s3_side_q[0];
  assign crd_win_upd_win = s3_idx;

  rsf_crd_lanes #(
      .IDX_W (RSF_WIN_W),
      .LANE_W(GntW)
  ) u_lanes (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (lat),
      .wr_en     (s3_side_q[1]),
      .wr_idx    (s3_idx),
      .wr_lane   (s3_lane),
      .rd_en     (tx_rd_en),
      .rd_idx    (tx_rd_addr),
      .rd_lane   (tx_rd_data),
      .ecc_q     (tx_ecc_q),
      .parity_err(reg_err[3])
  );

  // message trigger and resync event: {trigger, peer, resync}
  assign event_d = {s2_trigger, s2_idx[RSF_WIN_W-1:RSF_CLASS_W], s2_resync};

  rsf_preg #(
      .WIDTH(RSF_EP_W + 2)
  ) u_event (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (event_d),
      .q    (event_q),
      .err  (parity_event_err)
  );


  assign trigger_valid = event_q[RSF_EP_W+1];
  assign trigger_peer = event_q[1+:RSF_EP_W];
  assign resync_evt = event_q[0];

  assign parity_err = (|reg_err) | parity_event_err;
  assign tvec_err = |cmp_err;
  assign ecc1_err = ecc_q[1] || tx_ecc_q[1];
  assign ecc2_err = ecc_q[0] || tx_ecc_q[0];

endmodule
