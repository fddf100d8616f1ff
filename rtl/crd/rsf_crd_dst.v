// Destination side of the credit protocol. The table holds one word per
// source peer with the windows of its four classes, so the request lanes of
// a control cell are applied in one pass and every other request changes
// one class's quarter. The pipeline has the same four stages as the source
// side. All credit accounting happens in the compute stage, so the reserved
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

  // Window word, grant part in the low bits, four to a peer word
  localparam integer GrantWordW = 48;
  localparam integer WinW = GrantWordW + 41;
  localparam integer WordW = RSF_NUM_CLASSES * WinW;

  // Request lane: {valid, sync, epoch, backlog, next, end}
  localparam integer LaneW = 2 + RSF_EPOCH_W + 3 * RSF_SEQ_W;

  // Grant lane for the message block: {valid, resync, epoch, limit}
  localparam integer GntW = 2 + RSF_EPOCH_W + RSF_SEQ_W;

  // Window update and grant lane of one class:
  // {lane epoch, resync, synced, next_seq, limit}
  localparam integer FieldW = RSF_EPOCH_W + 2 + 2 * RSF_SEQ_W;

  // request: {valid, op, peer, class, payload}
  localparam integer PayloadW = RSF_NUM_CLASSES * LaneW;
  localparam integer ArgW = RSF_CLASS_W + PayloadW;
  localparam integer ReqStageW = 1 + 3 + RSF_EP_W + ArgW;
  localparam integer HistW = 1 + RSF_EP_W + WordW;

  // grant lane fields of a window word
  localparam integer EpochLo = 24;
  localparam integer ResyncBit = 44;
  localparam integer ResyncEpochLo = 45;

  localparam [2:0] OpInit = 3'd0;
  localparam [2:0] OpLane = 3'd1;
  localparam [2:0] OpVisit = 3'd3;
  localparam [2:0] OpRetry = 3'd4;
  localparam [2:0] OpUnsync = 3'd5;
  localparam [2:0] OpClear = 3'd6;
  localparam [2:0] OpScan = 3'd7;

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
  wire                                   scan_active;
  wire                                   scan_init;
  wire                                   idle_slot;
  wire                                   refresh_turn;
  wire [                   RSF_EP_W-1:0] refresh_peer;
  wire [                  RSF_WIN_W-1:0] refresh_idx;
  wire [                  ReqStageW-1:0] s0_d;
  wire                                   upd_room;

  // Pipeline
  wire [                  ReqStageW-1:0] s2_q;
  wire [                            1:0] ecc_q;

  // Compute
  wire                                   s2_valid;
  wire [                            2:0] s2_op;
  wire [                   RSF_EP_W-1:0] s2_peer;
  wire [                RSF_CLASS_W-1:0] s2_class;
  wire [                  RSF_WIN_W-1:0] s2_idx;
  wire [                   PayloadW-1:0] s2_payload;
  wire [                      WordW-1:0] s2_cur;
  wire [                      WordW-1:0] s2_new;
  wire [            RSF_NUM_CLASSES-1:0] win_upd;
  wire [  RSF_NUM_CLASSES*RSF_SEQ_W-1:0] win_limit;
  wire [  RSF_NUM_CLASSES*RSF_SEQ_W-1:0] win_freed;
  wire [  RSF_NUM_CLASSES*RSF_SEQ_W-1:0] win_end;
  wire [  RSF_NUM_CLASSES*RSF_SEQ_W-1:0] win_next;
  wire [  RSF_NUM_CLASSES*RSF_SEQ_W-1:0] win_backlog;
  wire [   RSF_NUM_CLASSES*DeficitW-1:0] win_deficit;
  wire [            RSF_NUM_CLASSES-1:0] win_visit_ok;
  wire [            RSF_NUM_CLASSES-1:0] win_visit_done;
  wire [            RSF_NUM_CLASSES-1:0] win_grant_check;
  wire [            RSF_NUM_CLASSES-1:0] win_claim;
  wire [            RSF_NUM_CLASSES-1:0] win_sync_start;
  wire [  RSF_NUM_CLASSES*RSF_SEQ_W-1:0] win_sync_seq;
  wire [RSF_NUM_CLASSES*RSF_EPOCH_W-1:0] win_sync_epoch;
  wire [       RSF_NUM_CLASSES*ResW-1:0] win_sync_held;
  wire [       RSF_NUM_CLASSES*ResW-1:0] win_res_add;
  wire [       RSF_NUM_CLASSES*ResW-1:0] win_res_release;
  wire [            RSF_NUM_CLASSES-1:0] win_retry_mark;
  wire [            RSF_NUM_CLASSES-1:0] win_retry_seen;
  wire [            RSF_NUM_CLASSES-1:0] win_trigger;
  wire [            RSF_NUM_CLASSES-1:0] win_push;
  wire [            RSF_NUM_CLASSES-1:0] win_resync;
  wire [     RSF_NUM_CLASSES*FieldW-1:0] win_fields;
  wire [       RSF_NUM_CLASSES*GntW-1:0] win_lane;
  wire [            RSF_NUM_CLASSES-1:0] win_tvec_err;
  wire                                   s2_lane;
  reg  [                RSF_CLASS_W-1:0] sync_class;
  wire [                  RSF_SEQ_W-1:0] cur_limit;
  wire [                  RSF_SEQ_W-1:0] cur_freed;
  wire [                  RSF_SEQ_W-1:0] cur_end;
  wire [                  RSF_SEQ_W-1:0] cur_next;
  wire [                  RSF_SEQ_W-1:0] cur_backlog;
  wire [                   DeficitW-1:0] cur_deficit;
  wire [                 RSF_MODE_W-1:0] s2_mode;
  wire                                   s2_gc;
  wire [              RSF_QUANTUM_W-1:0] quantum;
  wire [                       ResW-1:0] sync_held;
  wire                                   grant_check;
  wire                                   visit_ok;
  wire [                     GrantW-1:0] visit_cells;
  wire                                   visit_completion;
  wire [                   DeficitW-1:0] visit_deficit;
  wire                                   visit_demand;
  wire                                   visit_keep;
  wire                                   visit_starve;
  wire                                   visit_room_short;
  wire                                   cur_demand;
  wire                                   retry_seen;
  wire                                   sync_start;
  wire [                  RSF_SEQ_W-1:0] sync_seq;
  wire [                RSF_EPOCH_W-1:0] sync_epoch_rob;
  reg  [                       ResW-1:0] res_release;
  reg  [                       ResW-1:0] res_add;
  wire                                   push_one;
  wire [            RSF_NUM_CLASSES-1:0] push_lanes;
  wire [                            1:0] inflight;

  // Credit space
  wire [                       ResW-1:0] room;
  wire                                   sync_busy;
  wire                                   space_sync_valid;
  wire [                  RSF_WIN_W-1:0] space_sync_win;
  wire [                  RSF_SEQ_W-1:0] space_sync_seq;
  wire [                RSF_EPOCH_W-1:0] space_sync_epoch;
  wire [            RSF_NUM_CLASSES-1:0] sync_onehot;
  wire [            RSF_NUM_CLASSES-1:0] s2_upd;
  wire [            RSF_NUM_CLASSES-1:0] lane_change;
  wire [            RSF_NUM_CLASSES-1:0] s2_report;

  // Write-back
  wire [                      HistW-1:0] s3_q;
  wire [            2*RSF_NUM_CLASSES:0] s3_side_q;
  wire [                   RSF_EP_W-1:0] s3_idx;
  wire [                      WordW-1:0] s3_word;
  wire [                     RSF_EP_W:0] event_q;
  wire [                     RSF_EP_W:0] event_d;
  wire                                   parity_event_err;

  wire [                            1:0] tx_ecc_q;

  // Read only by the bound checker and the testbenches
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                  ReqStageW-1:0] s0_q;
  wire [                  ReqStageW-1:0] s1_q;
  wire [                       ResW-1:0] reserved_q;
  wire [                            1:0] ram_double;
  wire                                   s3_write;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [                            4:0] reg_err;
  wire                                   cmp_err;

  rsf_crd_dst_arb u_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .lat            (lat),
      .clear          (clear),
      .unsync_mask    (unsync_mask),
      .forget_mask    (forget_mask),
      .lane_valid     (lane_valid),
      .lane_peer      (lane_peer),
      .lane_bits      (lane_bits),
      .lane_done      (lane_done),
      .rob_free_valid (rob_free_valid),
      .rob_free_win   (rob_free_win),
      .rob_free_seq   (rob_free_seq),
      .rob_free_epoch (rob_free_epoch),
      .free_overflow  (free_overflow),
      .reclaim_fire   (reclaim_fire),
      .reclaim_all    (reclaim_all),
      .pick_valid     (pick_valid),
      .pick_win       (pick_win),
      .pick_cont      (pick_cont),
      .pick_take      (pick_take),
      .sync_busy      (sync_busy),
      .upd_room       (upd_room),
      .refresh_turn   (refresh_turn),
      .refresh_idx    (refresh_idx),
      .retry_mark     (win_retry_mark),
      .retry_mark_peer(s2_peer),
      .retry_seen     (retry_seen),
      .scan_active    (scan_active),
      .scan_init      (scan_init),
      .idle_slot      (idle_slot),
      .s0_d           (s0_d),
      .parity_err     (reg_err[0])
  );

  // peer table
  assign s2_valid = s2_q[ReqStageW-1];
  assign s2_op = s2_q[ReqStageW-2-:3];
  assign s2_peer = s2_q[ArgW+:RSF_EP_W];
  assign s2_class = s2_q[PayloadW+:RSF_CLASS_W];
  assign s2_idx = s2_q[PayloadW+:RSF_WIN_W];
  assign s2_payload = s2_q[PayloadW-1:0];
  assign s2_lane = (s2_op == OpLane);

  // The table counts its refresh over peers, and the refresh visits one
  // window of that peer in turn with the low bits of the count.
  rsf_crd_table #(
      .IDX_W    (RSF_EP_W),
      .ARG_W    (ArgW),
      .WORD_W   (WordW),
      .LOW_W    (GrantWordW),
      .QUARTER_W(WinW),
      .SIDE_W   (1 + 2 * RSF_NUM_CLASSES)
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
      .refresh_idx (refresh_peer),
      .cur_word    (s2_cur),
      .wr_en       (s2_valid),
      .wr_word     (s2_new),
      .side_d      ({s2_valid && (s2_op == OpInit), s2_upd, s2_report}),
      .side_q      (s3_side_q),
      .s3_q        (s3_q),
      .ram_double  (ram_double),
      .ecc_q       (ecc_q),
      .parity_err  (reg_err[1])
  );

  rsf_preg #(
      .WIDTH(RSF_CLASS_W)
  ) u_refresh_class (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (idle_slot && refresh_turn && (refresh_peer == {RSF_EP_W{1'b1}})),
      .d    (refresh_idx[RSF_CLASS_W-1:0] + 1'b1),
      .q    (refresh_idx[RSF_CLASS_W-1:0]),
      .err  (reg_err[2])
  );

  assign refresh_idx[RSF_WIN_W-1:RSF_CLASS_W] = refresh_peer;

  // Window rules, one copy per class. A control cell hits all four windows
  // of the peer, every other request only the window of its class. A copy
  // that is not hit sees an empty slot and passes its quarter through.
  genvar k;
  generate
    for (k = 0; k < RSF_NUM_CLASSES; k = k + 1) begin : g_win
      localparam [RSF_CLASS_W-1:0] Class = k;
      wire hit;
      wire [RSF_MODE_W-1:0] mode;
      wire [RSF_NUM_CLASSES-1:0] below;
      wire busy;

      assign hit = s2_lane || (s2_class == Class);
      assign mode = csr_class_mode[k*RSF_MODE_W+:RSF_MODE_W];
      assign below = (4'b0001 << k) - 1'b1;

      // Only the resync mark and the epoch of a lane can change without its
      // limit or synced flag.
      assign lane_change[k] = s2_valid && (s2_op != OpInit) &&
          ((s2_new[k*WinW+ResyncBit] != s2_cur[k*WinW+ResyncBit]) ||
           (s2_new[k*WinW+ResyncEpochLo+:RSF_EPOCH_W] != s2_cur[k*WinW+ResyncEpochLo+:RSF_EPOCH_W]) ||
           (s2_new[k*WinW+EpochLo+:RSF_EPOCH_W] != s2_cur[k*WinW+EpochLo+:RSF_EPOCH_W]));
      assign busy = sync_busy || (|(win_claim & below));

      rsf_crd_dst_word u_word (
          .clk             (clk),
          .rst_n           (rst_n),
          .lat             (lat),
          .tv_req          (tv_req),
          .run             (run),
          .s2_valid        (s2_valid && hit),
          .s2_op           (hit ? s2_op : OpInit),
          .s2_arg          (s2_lane ? s2_payload[k*LaneW+:LaneW] : s2_payload[LaneW-1:0]),
          .s2_cur          (s2_cur[k*WinW+:WinW]),
          .s2_gc           (mode == RSF_MODE_GC),
          .sync_busy       (busy),
          .visit_cells     (visit_cells),
          .visit_completion(visit_completion),
          .visit_deficit   (visit_deficit),
          .visit_demand    (visit_demand),
          .cur_demand      (cur_demand),
          .s2_new          (s2_new[k*WinW+:WinW]),
          .s2_upd          (win_upd[k]),
          .cur_limit       (win_limit[k*RSF_SEQ_W+:RSF_SEQ_W]),
          .cur_freed       (win_freed[k*RSF_SEQ_W+:RSF_SEQ_W]),
          .cur_end         (win_end[k*RSF_SEQ_W+:RSF_SEQ_W]),
          .cur_next        (win_next[k*RSF_SEQ_W+:RSF_SEQ_W]),
          .cur_backlog     (win_backlog[k*RSF_SEQ_W+:RSF_SEQ_W]),
          .cur_deficit     (win_deficit[k*DeficitW+:DeficitW]),
          .visit_ok        (win_visit_ok[k]),
          .visit_done      (win_visit_done[k]),
          .grant_check     (win_grant_check[k]),
          .sync_claim      (win_claim[k]),
          .sync_start      (win_sync_start[k]),
          .sync_seq        (win_sync_seq[k*RSF_SEQ_W+:RSF_SEQ_W]),
          .sync_epoch_rob  (win_sync_epoch[k*RSF_EPOCH_W+:RSF_EPOCH_W]),
          .sync_held       (win_sync_held[k*ResW+:ResW]),
          .res_add         (win_res_add[k*ResW+:ResW]),
          .res_release     (win_res_release[k*ResW+:ResW]),
          .retry_mark      (win_retry_mark[k]),
          .retry_seen      (win_retry_seen[k]),
          .s2_trigger      (win_trigger[k]),
          .s2_push         (win_push[k]),
          .s2_resync       (win_resync[k]),
          .s3_word         (s3_word[k*WinW+:WinW]),
          .upd_limit       (win_fields[k*FieldW+:RSF_SEQ_W]),
          .upd_next        (win_fields[k*FieldW+RSF_SEQ_W+:RSF_SEQ_W]),
          .upd_synced      (win_fields[k*FieldW+2*RSF_SEQ_W]),
          .s3_lane         (win_lane[k*GntW+:GntW]),
          .tvec_err        (win_tvec_err[k])
      );
    end
  endgenerate

  // the grant lane's resync mark and epoch ride with the window update
  generate
    for (k = 0; k < RSF_NUM_CLASSES; k = k + 1) begin : g_fields
      assign win_fields[k*FieldW+2*RSF_SEQ_W+1] = win_lane[k*GntW+RSF_EPOCH_W+RSF_SEQ_W];
      assign win_fields[k*FieldW+2*RSF_SEQ_W+2+:RSF_EPOCH_W] = win_lane[k*GntW+RSF_SEQ_W+:RSF_EPOCH_W];
    end
  endgenerate

  // The grant decision works on the window of the request's class.
  assign cur_limit = win_limit[s2_class*RSF_SEQ_W+:RSF_SEQ_W];
  assign cur_freed = win_freed[s2_class*RSF_SEQ_W+:RSF_SEQ_W];
  assign cur_end = win_end[s2_class*RSF_SEQ_W+:RSF_SEQ_W];
  assign cur_next = win_next[s2_class*RSF_SEQ_W+:RSF_SEQ_W];
  assign cur_backlog = win_backlog[s2_class*RSF_SEQ_W+:RSF_SEQ_W];
  assign cur_deficit = win_deficit[s2_class*DeficitW+:DeficitW];
  assign visit_ok = win_visit_ok[s2_class];
  assign grant_check = |win_grant_check;
  assign retry_seen = |win_retry_seen;

  assign s2_mode = csr_class_mode[s2_class*RSF_MODE_W+:RSF_MODE_W];
  assign s2_gc = (s2_mode == RSF_MODE_GC);
  assign quantum = csr_quantum[s2_class*RSF_QUANTUM_W+:RSF_QUANTUM_W];

  rsf_crd_grant u_grant (
      .clk        (clk),
      .rst_n      (rst_n),
      .lat        (lat),
      .tv_req     (tv_req),
      .check      (grant_check),
      .visit      (visit_ok),
      .cont       (s2_payload[0]),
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
      .tvec_err   (cmp_err)
  );

  // At most one window of a pass starts a sync, and only a window that is
  // hit changes the reservation, so the copies are merged by OR.
  always @* begin : p_merge
    integer c;
    sync_class  = {RSF_CLASS_W{1'b0}};
    res_add     = {ResW{1'b0}};
    res_release = {ResW{1'b0}};
    for (c = 0; c < RSF_NUM_CLASSES; c = c + 1) begin
      if (win_sync_start[c]) begin
        sync_class = c[RSF_CLASS_W-1:0];
      end
      res_add = res_add | win_res_add[c*ResW+:ResW];
      res_release = res_release | win_res_release[c*ResW+:ResW];
    end
  end

  assign sync_start = |win_sync_start;

  // The window of a sync always sends an update, which the sync rides with,
  // and so does a window whose grant lane changes.
  assign sync_onehot = sync_start ? (4'b0001 << sync_class) : {RSF_NUM_CLASSES{1'b0}};
  assign s2_report = win_upd | sync_onehot;
  assign s2_upd = s2_report | lane_change;
  assign sync_seq = win_sync_seq[sync_class*RSF_SEQ_W+:RSF_SEQ_W];
  assign sync_epoch_rob = win_sync_epoch[sync_class*RSF_EPOCH_W+:RSF_EPOCH_W];
  assign sync_held = win_sync_held[sync_class*ResW+:ResW];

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
      .sync_win          ({s2_peer, sync_class}),
      .sync_held         (sync_held),
      .sync_seq          (sync_seq),
      .sync_epoch        (sync_epoch_rob),
      .room              (room),
      .sync_busy         (sync_busy),
      .reserved_q        (reserved_q),
      .crd_sync_valid    (space_sync_valid),
      .crd_sync_win      (space_sync_win),
      .crd_sync_seq      (space_sync_seq),
      .crd_sync_epoch    (space_sync_epoch),
      .parity_err        (reg_err[3])
  );

  // the rest of the scheduler feedback, straight from the compute stage
  assign visit_done = |win_visit_done;
  assign visit_gc = s2_gc;
  assign visit_win = s2_idx;
  // Only a window or space block lets a BE window go next. A GC window short
  // of tokens or deficit keeps its turn.
  assign visit_blocked = visit_demand && (visit_cells == {GrantW{1'b0}}) && visit_room_short;
  assign grant_cells = visit_cells;
  assign completion = visit_completion;
  assign starve_see = visit_starve;

  assign push_one = !s2_lane && win_push[s2_class];
  assign push_lanes = s2_lane ? win_push : {RSF_NUM_CLASSES{1'b0}};

  // Requests in s0 to s2 that may change what rob sees of a window. Each
  // needs one entry of the update queue at most.
  function automatic changes_window;
    input [ReqStageW-1:0] req;
    reg [2:0] op;
    begin
      op = req[ReqStageW-2-:3];
      changes_window = req[ReqStageW-1] && ((op == OpLane) || (op == OpVisit) ||
          (op == OpRetry) || (op == OpUnsync) || (op == OpClear) || (op == OpScan));
    end
  endfunction

  assign inflight = {1'b0, changes_window(
      s0_q
  )} + {1'b0, changes_window(
      s1_q
  )} + {1'b0, changes_window(
      s2_q
  )};

  assign s3_write = s3_q[HistW-1];
  assign s3_idx = s3_q[WordW+:RSF_EP_W];
  assign s3_word = s3_q[WordW-1:0];

  rsf_crd_dst_out u_out (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lat                 (lat),
      .clear               (clear),
      .inflight            (inflight),
      .upd_room            (upd_room),
      .s2_peer             (s2_peer),
      .push_one            (push_one),
      .push_one_win        (s2_idx),
      .push_keep           (visit_keep),
      .push_visit          (|win_visit_done),
      .push_lanes          (push_lanes),
      .resync_mask         (win_resync),
      .s3_write            (s3_write),
      .s3_peer             (s3_idx),
      .s3_upd              (s3_side_q[RSF_NUM_CLASSES+:RSF_NUM_CLASSES]),
      .s3_report           (s3_side_q[RSF_NUM_CLASSES-1:0]),
      .s3_fields           (win_fields),
      .s3_init             (s3_side_q[2*RSF_NUM_CLASSES]),
      .sync_valid          (space_sync_valid),
      .sync_win            (space_sync_win),
      .sync_seq            (space_sync_seq),
      .sync_epoch          (space_sync_epoch),
      .push_valid          (push_valid),
      .push_win            (push_win),
      .push_keep_q         (push_keep),
      .push_visit_q        (push_visit),
      .crd_win_upd_valid   (crd_win_upd_valid),
      .crd_win_upd_win     (crd_win_upd_win),
      .crd_win_upd_limit   (crd_win_upd_limit),
      .crd_win_upd_src_next(crd_win_upd_src_next),
      .crd_win_upd_synced  (crd_win_upd_synced),
      .crd_sync_valid      (crd_sync_valid),
      .crd_sync_win        (crd_sync_win),
      .crd_sync_seq        (crd_sync_seq),
      .crd_sync_epoch      (crd_sync_epoch),
      .resync_evt          (resync_evt),
      .tx_rd_en            (tx_rd_en),
      .tx_rd_addr          (tx_rd_addr),
      .tx_rd_data          (tx_rd_data),
      .ecc_q               (tx_ecc_q),
      .parity_err          (reg_err[4])
  );

  // message trigger: {trigger, peer}
  assign event_d = {|win_trigger, s2_peer};

  rsf_preg #(
      .WIDTH(RSF_EP_W + 1)
  ) u_event (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (event_d),
      .q    (event_q),
      .err  (parity_event_err)
  );

  assign trigger_valid = event_q[RSF_EP_W];
  assign trigger_peer = event_q[RSF_EP_W-1:0];

  assign parity_err = (|reg_err) | parity_event_err;
  assign tvec_err = cmp_err | (|win_tvec_err);
  assign ecc1_err = ecc_q[1] || tx_ecc_q[1];
  assign ecc2_err = ecc_q[0] || tx_ecc_q[0];

endmodule
