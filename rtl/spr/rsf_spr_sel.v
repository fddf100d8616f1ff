// Slot selector for the four plane transmitters. We judge the slow inputs
// two cycles before each slot start, decide one cycle before it, pop in the
// slot start cycle, and the choice travels down a short pipeline to the load
// three cycles later. A slot carries its calendar's scheduled cell first,
// then an urgent keepalive, the next cell of the credit packet in progress or
// a control cell, or an idle keepalive. A plane that is up but out of the
// active mask carries only keepalives and its owed close cells. No slot is
// decided while rsf_cal warns of a realignment or while its plane would still
// be sending at the load, so every cell starts on the grid it was decided on.
// A credit cell whose plane goes down before its load is kept and sent in a
// later slot.
module rsf_spr_sel (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        sm_latent,
    input  wire        sm_kill,
    input  wire        csr_enable,
    input  wire [ 7:0] csr_class_mode,
    input  wire [ 4:0] cal_phase,
    input  wire        cal_realign,
    input  wire        cal_locked,
    input  wire [31:0] cal_entry,
    input  wire [63:0] ing_voq_nonempty,
    input  wire [63:0] ing_voq_sched,
    input  wire        ing_cell_valid,
    input  wire        ing_cell_eop,
    input  wire [63:0] crd_voq_elig,
    input  wire [63:0] crd_voq_more,
    input  wire        crd_go_done,
    input  wire        crd_go_ok,
    input  wire [11:0] crd_go_seq,
    input  wire [ 5:0] crd_go_len,
    input  wire        crd_quiet,
    input  wire        crd_ctl_valid,
    input  wire [ 3:0] crd_ctl_peer,
    input  wire [ 3:0] crd_ctl_plane_mask,
    input  wire        crd_ctl_refresh,
    input  wire [ 3:0] plane_active,
    input  wire [ 3:0] plane_up,
    input  wire [ 3:0] close_any,
    input  wire [15:0] close_peer,
    input  wire [ 3:0] tx_credit_avail,
    input  wire [ 3:0] tx_free,
    input  wire [ 3:0] tx_ka_due,
    input  wire [ 3:0] rx_quiet,
    input  wire [63:0] peer_rx_mask,
    input  wire [63:0] peer_credit_mask,
    input  wire        data_refused,
    output wire        spr_pop_valid,
    output wire [ 5:0] spr_pop_voq,
    output wire [ 1:0] spr_pop_tag,
    output wire        spr_go_valid,
    output wire [ 5:0] spr_go_voq,
    output wire        ld_valid,
    output wire [ 1:0] ld_plane,
    output wire [ 1:0] ld_kind,
    output wire        ld_close,
    output wire        ld_kept,
    output wire [ 5:0] ld_voq,
    output wire [11:0] ld_seq,
    output wire        sched_miss,
    output wire        sel_err
);

  `include "rsf_params.vh"
  `include "rsf_cell.vh"
  `include "rsf_regs.vh"

  localparam integer KindW = 2;
  localparam integer StageW = 4 + RSF_PLANE_W + KindW + RSF_VOQ_W + RSF_SEQ_W;
  localparam integer CloseBit = StageW - 3;
  localparam integer KeptBit = StageW - 4;
  localparam integer HoldW = 3;
  localparam [HoldW-1:0] EopHoldCycles = 3'd4;
  localparam integer DecisionLead = 1;
  localparam integer Phase0Num = RSF_SLOT_CYCLES - DecisionLead;
  localparam integer Phase1Num = RSF_PLANE_OFFSET - DecisionLead;
  localparam integer Phase2Num = 2 * RSF_PLANE_OFFSET - DecisionLead;
  localparam integer Phase3Num = 3 * RSF_PLANE_OFFSET - DecisionLead;
  localparam [RSF_PHASE_W-1:0] DecidePhase0 = Phase0Num[RSF_PHASE_W-1:0];
  localparam [RSF_PHASE_W-1:0] DecidePhase1 = Phase1Num[RSF_PHASE_W-1:0];
  localparam [RSF_PHASE_W-1:0] DecidePhase2 = Phase2Num[RSF_PHASE_W-1:0];
  localparam [RSF_PHASE_W-1:0] DecidePhase3 = Phase3Num[RSF_PHASE_W-1:0];
  localparam [RSF_PHASE_W-1:0] PrepPhase0 = DecidePhase0 - 1'b1;
  localparam [RSF_PHASE_W-1:0] PrepPhase1 = DecidePhase1 - 1'b1;
  localparam [RSF_PHASE_W-1:0] PrepPhase2 = DecidePhase2 - 1'b1;
  localparam [RSF_PHASE_W-1:0] PrepPhase3 = DecidePhase3 - 1'b1;
  localparam [RSF_PHASE_W-1:0] EarlyPhase0 = PrepPhase0 - 1'b1;
  localparam [RSF_PHASE_W-1:0] EarlyPhase1 = PrepPhase1 - 1'b1;
  localparam [RSF_PHASE_W-1:0] EarlyPhase2 = PrepPhase2 - 1'b1;
  localparam [RSF_PHASE_W-1:0] EarlyPhase3 = PrepPhase3 - 1'b1;
  localparam integer PrepW = 1 + RSF_PLANE_W + RSF_VOQ_W + 8 + RSF_EP_W;
  localparam integer EntryValidBit = 6;
  localparam integer CtlWaitW = 3;
  localparam [CtlWaitW-1:0] CtlWaitMax = 3'd7;

  // Slot decision
  wire                          early_now;
  reg     [    RSF_PLANE_W-1:0] early_plane;
  wire                          early_q;
  wire                          prep_now;
  wire    [    RSF_PLANE_W-1:0] prep_plane;
  reg     [    RSF_PHASE_W-1:0] prep_phase;
  wire                          prep_sched;
  wire                          prep_sched_path;
  wire                          prep_data;
  wire                          prepped_q;
  wire    [    RSF_PLANE_W-1:0] plane;
  wire    [      RSF_VOQ_W-1:0] sched_voq_q;
  wire                          sched_q;
  wire                          returning_q;
  wire                          sched_path_q;
  wire                          data_path_q;
  wire                          ka_due_q;
  wire                          close_want_q;
  wire    [       RSF_EP_W-1:0] close_peer_q;
  wire                          take_close;
  reg     [    RSF_PHASE_W-1:0] decide_phase;
  wire                          decide;
  wire                          credit_now;
  wire                          plane_free;
  wire                          plane_loading;
  wire                          slot_open;
  wire                          can_send;
  wire                          want_ctl;
  wire                          ctl_urgent;
  wire    [       CtlWaitW-1:0] ctl_wait_q;
  wire    [       CtlWaitW-1:0] ctl_wait_d;
  wire                          want_data;
  wire                          take_ctl;
  wire                          take_ka;
  wire                          take_data;
  wire                          ka_urgent;
  wire                          ctl_busy;
  wire    [ RSF_NUM_PLANES-1:0] ctl_peer_mask;
  wire                          ctl_plane_ok;
  reg     [          KindW-1:0] kind_d;

  // Scheduled slot
  wire    [RSF_CAL_ENTRY_W-1:0] entry;
  wire    [      RSF_VOQ_W-1:0] entry_voq;
  wire    [       RSF_EP_W-1:0] entry_dest;
  wire                          entry_in_flight;
  wire                          entry_returning;
  wire                          entry_open;
  wire                          entry_held;
  wire                          sched_head;
  wire                          sched_want;
  wire                          take_sched;

  // Scheduled packets in progress
  wire    [    RSF_NUM_VOQ-1:0] open_q;
  reg     [    RSF_NUM_VOQ-1:0] open_d;
  wire                          open_update;
  wire    [      RSF_VOQ_W-1:0] hold_voq_q;
  wire    [          HoldW-1:0] hold_count_q;
  wire    [          HoldW-1:0] hold_count_d;
  wire                          hold_start;
  wire                          sched_return;

  // Scheduled sequence table
  reg     [        RSF_SEQ_W:0] seq_table_q      [0:RSF_NUM_VOQ-1];
  wire    [    RSF_NUM_VOQ-1:0] seq_written_q;
  wire    [    RSF_NUM_VOQ-1:0] seq_written_d;
  wire    [        RSF_SEQ_W:0] seq_word;
  wire    [      RSF_SEQ_W-1:0] sched_seq;
  wire    [      RSF_SEQ_W-1:0] sched_seq_next;
  wire                          seq_use;
  wire                          seq_parity_err;

  // Mode change hold
  wire    [    RSF_NUM_VOQ-1:0] mode_credit_wait;
  wire                          entry_mode_wait;

  // Credit packet in progress
  wire                          pkt_active_q;
  wire    [      RSF_VOQ_W-1:0] pkt_voq_q;
  wire    [      RSF_SEQ_W-1:0] pkt_seq_q;
  wire    [       RSF_EP_W-1:0] pkt_dest;
  wire                          credit_err;
  wire                          want_next;
  wire                          take_next;

  // Credit cell kept after a refused load
  wire                          kept_valid_q;
  wire                          kept_valid_d;
  wire    [      RSF_VOQ_W-1:0] kept_voq_q;
  wire    [      RSF_SEQ_W-1:0] kept_seq_q;
  wire    [      RSF_VOQ_W-1:0] kept_voq;
  wire    [      RSF_SEQ_W-1:0] kept_seq;
  wire    [       RSF_EP_W-1:0] kept_path_dest;
  wire                          prep_kept;
  wire                          kept_path_q;
  wire                          kept_in_pipe;
  wire                          kept_held;
  wire                          kept_open;
  wire                          want_kept;
  wire                          take_kept;
  wire                          kept_err;

  // Pipeline
  wire    [         StageW-1:0] stage_s1;
  wire    [         StageW-1:0] stage_s2;
  wire    [         StageW-1:0] stage_s3;
  wire    [         StageW-1:0] stage_s4;
  wire                          valid_s1;
  wire                          pop_s1;
  wire                          close_s1;
  wire                          kept_s1;
  wire    [    RSF_PLANE_W-1:0] plane_s1;
  wire    [          KindW-1:0] kind_s1;
  wire    [      RSF_VOQ_W-1:0] voq_s1;
  wire    [      RSF_SEQ_W-1:0] seq_s1;
  wire                          sched_s1;
  wire                          valid_s2;
  wire                          valid_s3;
  wire    [    RSF_PLANE_W-1:0] plane_s2;
  wire    [    RSF_PLANE_W-1:0] plane_s3;
  wire                          sched_s2;
  wire                          sched_s3;
  wire                          ctl_s2;
  wire                          ctl_s3;
  wire                          ctl_s4;
  wire                          pop_s4;
  wire    [         StageW-1:0] stage_s1_next;
  wire    [         StageW-1:0] stage_s2_next;
  wire    [                9:0] err_vec;
  integer                       open_index;

  // Early cycle, two before each decision
  assign early_now = (cal_phase == EarlyPhase0) || (cal_phase == EarlyPhase1) ||
                     (cal_phase == EarlyPhase2) || (cal_phase == EarlyPhase3);

  always @* begin
    if (cal_phase == EarlyPhase1) begin
      early_plane = 2'd1;
    end else if (cal_phase == EarlyPhase2) begin
      early_plane = 2'd2;
    end else if (cal_phase == EarlyPhase3) begin
      early_plane = 2'd3;
    end else begin
      early_plane = 2'd0;
    end
  end

  // The calendar entry of a slot holds from long before the slot, so we
  // pick it out here
  rsf_preg #(
      .WIDTH(1 + RSF_PLANE_W + RSF_CAL_ENTRY_W)
  ) u_early (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({early_now, early_plane, cal_entry[RSF_CAL_ENTRY_W*early_plane+:RSF_CAL_ENTRY_W]}),
      .q    ({early_q, prep_plane, entry}),
      .err  (err_vec[7])
  );

  // Preparation cycle, one before each decision. Everything that comes from
  // slow state is judged here for the plane about to decide, which keeps the
  // decision itself short. What is judged a cycle early can only lag, and a
  // lag only ever withholds a cell, except for the link credit, which is
  // checked in the decision cycle.
  assign prep_now = early_q && (cal_phase == prep_phase);

  always @* begin
    case (prep_plane)
      2'd1: prep_phase = PrepPhase1;
      2'd2: prep_phase = PrepPhase2;
      2'd3: prep_phase = PrepPhase3;
      default: prep_phase = PrepPhase0;
    endcase
  end

  assign entry_dest = entry[RSF_EP_W-1:0];
  assign entry_voq = {entry_dest, entry[RSF_EP_W+:RSF_CLASS_W]};

  // A VOQ whose cell is still on its way back from rsf_ing must not be judged
  // by the summaries, which may not have seen that pop yet. The cell in the
  // third stage returns in the decision cycle, where its EOP flag tells us
  // whether more cells follow.
  assign entry_in_flight = (sched_s1 && (voq_s1 == entry_voq)) ||
                           (sched_s2 && (stage_s2[RSF_SEQ_W+:RSF_VOQ_W] == entry_voq));
  assign entry_returning = sched_s3 && (stage_s3[RSF_SEQ_W+:RSF_VOQ_W] == entry_voq);
  assign entry_held = ((hold_count_q != {HoldW{1'b0}}) && (hold_voq_q == entry_voq)) ||
                      (hold_start && (ld_voq == entry_voq));
  assign entry_open = open_q[entry_voq] || (sched_return && (ld_voq == entry_voq) && !ing_cell_eop);

  assign sched_head = !entry_in_flight && !entry_held && !entry_mode_wait &&
                      (entry_returning || entry_open ||
                       (ing_voq_sched[entry_voq] && ing_voq_nonempty[entry_voq]));

  assign prep_sched = cal_locked && !crd_quiet && entry[EntryValidBit] && sched_head;
  assign prep_sched_path = plane_active[prep_plane] && peer_rx_mask[{entry_dest, prep_plane}];

  assign pkt_dest = pkt_voq_q[RSF_VOQ_W-1:RSF_CLASS_W];
  assign prep_data = pkt_active_q && plane_active[prep_plane] &&
                     peer_credit_mask[{pkt_dest, prep_plane}];

  // A cell refused in the decision cycle itself is in the third stage now,
  // so we judge its path unless a cell is kept already
  assign kept_path_dest = kept_valid_q ? kept_voq_q[RSF_VOQ_W-1:RSF_CLASS_W] :
                          stage_s3[RSF_SEQ_W+RSF_CLASS_W+:RSF_EP_W];
  assign prep_kept = plane_active[prep_plane] && peer_credit_mask[{kept_path_dest, prep_plane}];

  rsf_preg #(
      .WIDTH(PrepW)
  ) u_prep (
      .clk(clk),
      .rst_n(rst_n),
      .lat(sm_latent),
      .en(1'b1),
      .d({
        prep_now,
        prep_plane,
        entry_voq,
        prep_sched,
        entry_returning,
        prep_sched_path,
        prep_data,
        prep_kept,
        tx_ka_due[prep_plane],
        tx_ka_due[prep_plane] && rx_quiet[prep_plane],
        close_any[prep_plane] && plane_up[prep_plane] && !plane_active[prep_plane],
        close_peer[RSF_EP_W*prep_plane+:RSF_EP_W]
      }),
      .q({
        prepped_q,
        plane,
        sched_voq_q,
        sched_q,
        returning_q,
        sched_path_q,
        data_path_q,
        kept_path_q,
        ka_due_q,
        ka_urgent,
        close_want_q,
        close_peer_q
      }),
      .err(err_vec[6])
  );

  // Decision cycle, one before each plane's slot start. A realignment of the
  // slot counters breaks the step from preparation to decision, and that
  // slot is then left empty.
  assign decide = prepped_q && (cal_phase == decide_phase);

  always @* begin
    case (plane)
      2'd1: decide_phase = DecidePhase1;
      2'd2: decide_phase = DecidePhase2;
      2'd3: decide_phase = DecidePhase3;
      default: decide_phase = DecidePhase0;
    endcase
  end

  // A cell is loaded four cycles after its decision, and we decide only if
  // the plane has finished its last cell by then. After a realignment that
  // skips the first slot of a plane whose cell from the old grid still runs.
  assign plane_loading = (valid_s1 && (plane_s1 == plane)) || (valid_s2 && (plane_s2 == plane)) ||
                         (valid_s3 && (plane_s3 == plane)) || (ld_valid && (ld_plane == plane));
  assign plane_free = tx_free[plane] && !plane_loading;

  assign slot_open = decide && csr_enable && !sm_kill && !cal_realign && plane_free;
  assign credit_now = tx_credit_avail[plane];

  assign sched_want = slot_open && sched_q && !(returning_q && ing_cell_eop);
  assign take_sched = sched_want && sched_path_q && credit_now;
  assign sched_miss = sched_want && !(sched_path_q && credit_now);

  // Other traffic in the slot
  assign can_send = slot_open && credit_now && !take_sched;

  // Control cells also keep to planes the peer can hear, unless it shares
  // none with us, in which case any active plane is better than blocking
  assign ctl_peer_mask = peer_rx_mask[RSF_NUM_PLANES*crd_ctl_peer+:RSF_NUM_PLANES];
  assign ctl_plane_ok = ctl_peer_mask[plane] || ((ctl_peer_mask & plane_active) == 4'd0);
  assign want_ctl = crd_ctl_valid && crd_ctl_plane_mask[plane] && plane_active[plane] &&
                    ctl_plane_ok && !ctl_busy;

  // A credit cell refused at its load is kept and goes in the next slot that
  // may carry it, ahead of the packet's next cell. Nothing newer of the
  // packet is taken while it is kept, so the cells still leave in sequence
  // order and the receiver's loss rule never skips it.
  assign kept_in_pipe = kept_s1 || stage_s2[KeptBit] || stage_s3[KeptBit] || ld_kept;
  assign kept_held = data_refused || (kept_valid_q && !ld_kept);
  assign kept_open = data_refused || (kept_valid_q && !kept_in_pipe);
  assign kept_voq = data_refused ? ld_voq : kept_voq_q;
  assign kept_seq = data_refused ? ld_seq : kept_seq_q;

  assign want_kept = kept_open && kept_path_q && !crd_quiet;
  assign want_next = data_path_q && pkt_active_q && !crd_quiet && !kept_held;
  assign want_data = want_kept || want_next;

  // A due keepalive waits for an idle slot, unless the receiver of the plane
  // has heard nothing for a keepalive period. Then it goes ahead of control
  // and data, so one-way traffic cannot starve the plane of its own keepalives.
  // A control cell gives way to credit data until data has passed it in
  // seven slots, which keeps control at no more than one slot in eight under
  // full load and still bounds its wait. A cell that pays a peer's owed
  // refresh goes first at once, because with many peers one slot in eight
  // of its plane cannot reach every peer within REFRESH.
  assign ctl_urgent = (ctl_wait_q == CtlWaitMax) || crd_ctl_refresh;
  assign take_ka = can_send && (ka_urgent || (ka_due_q && !want_ctl && !want_data && !close_want_q));
  assign take_ctl = can_send && !ka_urgent && want_ctl && (!want_data || ctl_urgent);
  assign take_data = can_send && !ka_urgent && want_data && !(want_ctl && ctl_urgent);
  assign take_kept = take_data && want_kept;
  assign take_next = take_data && !want_kept;

  // Data and crd's control cells need an active plane, so a close never
  // meets them in one slot
  assign take_close = can_send && !ka_urgent && close_want_q;

  assign ctl_wait_d = (!crd_ctl_valid || take_ctl) ? {CtlWaitW{1'b0}} :
                      (want_ctl && take_data) ? ctl_wait_q + 1'b1 : ctl_wait_q;

  rsf_preg #(
      .WIDTH(CtlWaitW)
  ) u_ctl_wait (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (slot_open),
      .d    (ctl_wait_d),
      .q    (ctl_wait_q),
      .err  (err_vec[8])
  );

  always @* begin
    if (take_sched) begin
      kind_d = RSF_KIND_SCHED;
    end else if (take_ka) begin
      kind_d = RSF_KIND_KEEPALIVE;
    end else if (take_ctl || take_close) begin
      kind_d = RSF_KIND_CTRL;
    end else begin
      kind_d = RSF_KIND_CREDIT;
    end
  end

  // Credit packets
  rsf_spr_credit u_credit (
      .clk             (clk),
      .rst_n           (rst_n),
      .sm_latent       (sm_latent),
      .sm_kill         (sm_kill),
      .csr_enable      (csr_enable),
      .csr_class_mode  (csr_class_mode),
      .ing_voq_nonempty(ing_voq_nonempty),
      .ing_voq_sched   (ing_voq_sched),
      .mode_wait       (mode_credit_wait),
      .crd_voq_elig    (crd_voq_elig),
      .crd_voq_more    (crd_voq_more),
      .crd_go_done     (crd_go_done),
      .crd_go_ok       (crd_go_ok),
      .crd_go_seq      (crd_go_seq),
      .crd_go_len      (crd_go_len),
      .crd_quiet       (crd_quiet),
      .plane_active    (plane_active),
      .peer_credit_mask(peer_credit_mask),
      .take_data       (take_next),
      .spr_go_valid    (spr_go_valid),
      .spr_go_voq      (spr_go_voq),
      .pkt_active      (pkt_active_q),
      .pkt_voq         (pkt_voq_q),
      .pkt_seq         (pkt_seq_q),
      .credit_err      (credit_err)
  );

  // Kept cell
  assign kept_valid_d = csr_enable && (data_refused || (kept_valid_q && !ld_kept));

  rsf_preg #(
      .WIDTH(1 + RSF_VOQ_W + RSF_SEQ_W)
  ) u_kept (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({kept_valid_d, kept_voq, kept_seq}),
      .q    ({kept_valid_q, kept_voq_q, kept_seq_q}),
      .err  (kept_err)
  );

  // Pipeline to the load
  assign stage_s1_next = {
    take_sched | take_ka | take_ctl | take_data | take_close,
    take_sched | take_next,
    take_close,
    take_kept,
    plane,
    kind_d,
    take_sched ? sched_voq_q : take_close ? {close_peer_q, {RSF_CLASS_W{1'b0}}} :
        take_kept ? kept_voq : pkt_voq_q,
    take_kept ? kept_seq : pkt_seq_q
  };

  rsf_preg #(
      .WIDTH(StageW)
  ) u_stage_s1 (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (stage_s1_next),
      .q    (stage_s1),
      .err  (err_vec[0])
  );

  assign {valid_s1, pop_s1, close_s1, kept_s1, plane_s1, kind_s1, voq_s1, seq_s1} = stage_s1;
  assign sched_s1 = pop_s1 && (kind_s1 == RSF_KIND_SCHED);

  // Scheduled sequence per flow, read and written back in the pop cycle.
  // Scheduled pops are at least four cycles apart, so no forwarding is needed.
  // A word counts as zero until it has been written since the last enable.
  assign seq_word = seq_table_q[voq_s1];
  assign sched_seq = seq_written_q[voq_s1] ? seq_word[RSF_SEQ_W-1:0] : {RSF_SEQ_W{1'b0}};
  assign sched_seq_next = sched_seq + 1'b1;
  assign seq_use = sched_s1 && csr_enable;
  assign seq_parity_err = sched_s1 && seq_written_q[voq_s1] && (^seq_word);

  always @(posedge clk) begin
    if (seq_use) begin
      seq_table_q[voq_s1] <= {(^sched_seq_next) ^ sm_latent, sched_seq_next};
    end
  end

  assign seq_written_d = !csr_enable ? {RSF_NUM_VOQ{1'b0}} :
                         seq_written_q | ({{(RSF_NUM_VOQ - 1) {1'b0}}, seq_use} << voq_s1);

  rsf_preg #(
      .WIDTH(RSF_NUM_VOQ)
  ) u_seq_written (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (seq_written_d),
      .q    (seq_written_q),
      .err  (err_vec[1])
  );

  assign stage_s2_next = {stage_s1[StageW-1:RSF_SEQ_W], sched_s1 ? sched_seq : seq_s1};

  rsf_preg #(
      .WIDTH(StageW)
  ) u_stage_s2 (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (stage_s2_next),
      .q    (stage_s2),
      .err  (err_vec[2])
  );

  rsf_preg #(
      .WIDTH(2 * StageW)
  ) u_stage_s34 (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({stage_s2, stage_s3}),
      .q    ({stage_s3, stage_s4}),
      .err  (err_vec[3])
  );

  assign valid_s2 = stage_s2[StageW-1];
  assign valid_s3 = stage_s3[StageW-1];
  assign plane_s2 = stage_s2[RSF_SEQ_W+RSF_VOQ_W+KindW+:RSF_PLANE_W];
  assign plane_s3 = stage_s3[RSF_SEQ_W+RSF_VOQ_W+KindW+:RSF_PLANE_W];
  assign sched_s2 = stage_s2[StageW-2] && (stage_s2[RSF_SEQ_W+RSF_VOQ_W+:KindW] == RSF_KIND_SCHED);
  assign sched_s3 = stage_s3[StageW-2] && (stage_s3[RSF_SEQ_W+RSF_VOQ_W+:KindW] == RSF_KIND_SCHED);
  assign ctl_s2 = stage_s2[StageW-1] && !stage_s2[CloseBit] &&
                  (stage_s2[RSF_SEQ_W+RSF_VOQ_W+:KindW] == RSF_KIND_CTRL);
  assign ctl_s3 = stage_s3[StageW-1] && !stage_s3[CloseBit] &&
                  (stage_s3[RSF_SEQ_W+RSF_VOQ_W+:KindW] == RSF_KIND_CTRL);
  assign ctl_s4 = stage_s4[StageW-1] && !stage_s4[CloseBit] &&
                  (stage_s4[RSF_SEQ_W+RSF_VOQ_W+:KindW] == RSF_KIND_CTRL);

  assign {ld_valid, pop_s4, ld_close, ld_kept, ld_plane, ld_kind, ld_voq, ld_seq} = stage_s4;

  // Pops in the slot start cycle
  assign spr_pop_valid = pop_s1;
  assign spr_pop_voq = voq_s1;
  assign spr_pop_tag = plane_s1;

  // A control cell stays claimed from its decision until the load
  assign ctl_busy = (valid_s1 && !close_s1 && (kind_s1 == RSF_KIND_CTRL)) || ctl_s2 || ctl_s3 ||
                    ctl_s4;

  // Scheduled packets in progress, learnt from the EOP of each returned cell
  assign sched_return = pop_s4 && (ld_kind == RSF_KIND_SCHED) && ing_cell_valid;
  assign open_update = sched_return || !csr_enable;

  always @* begin
    open_d = open_q;
    for (open_index = 0; open_index < RSF_NUM_VOQ; open_index = open_index + 1) begin
      if (!csr_enable) begin
        open_d[open_index] = 1'b0;
      end else if (ld_voq == open_index[RSF_VOQ_W-1:0]) begin
        open_d[open_index] = !ing_cell_eop;
      end
    end
  end

  rsf_preg #(
      .WIDTH(RSF_NUM_VOQ)
  ) u_open (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (open_update),
      .d    (open_d),
      .q    (open_q),
      .err  (err_vec[4])
  );

  // After the EOP returns the VOQ rests for one more slot, which gives
  // rsf_ing time to update its summaries for the next head packet
  assign hold_start = sched_return && ing_cell_eop;
  assign hold_count_d = hold_start ? EopHoldCycles :
                        (hold_count_q != {HoldW{1'b0}}) ? hold_count_q - 1'b1 : hold_count_q;

  rsf_preg #(
      .WIDTH(RSF_VOQ_W + HoldW)
  ) u_hold (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({hold_start ? ld_voq : hold_voq_q, hold_count_d}),
      .q    ({hold_voq_q, hold_count_q}),
      .err  (err_vec[5])
  );

  // Mode change hold. A kept cell renews its VOQ's hold in every cycle until
  // it is sent, so the hold runs from its resend.
  rsf_spr_mode u_mode (
      .clk        (clk),
      .rst_n      (rst_n),
      .sm_latent  (sm_latent),
      .take_sched (take_sched),
      .sched_voq  (sched_voq_q),
      .take_data  (take_data || kept_held),
      .data_voq   (take_next ? pkt_voq_q : kept_voq),
      .entry_voq  (entry_voq),
      .credit_wait(mode_credit_wait),
      .entry_wait (entry_mode_wait),
      .err        (err_vec[9])
  );

  assign sel_err = (|err_vec) | credit_err | seq_parity_err | kept_err;

endmodule
