// Release queues of the scheduled class, one per plane.
// An admitted cell gets its release time (stamp plus the D in force at the
// stamp's superframe) and joins its plane's queue, a linked list in a small
// two-port RAM whose word at a cell holds the address and release time of the
// cell behind it. Each head sits in flops and is released by two diverse
// compares that must agree: the timebase plus the lead equal to the release
// time, and a countdown loaded when the cell becomes head. After a decrease
// of D, a cell of the new D whose release time is not after the last one the
// old D allows is dropped, so no stream leaves out of order across planes.
// Admission takes two stages: the first picks the D and the release time, the
// second checks them against the timebase and the plane, and the decision
// leaves a flop two cycles after arr_valid.
module rsf_rob_rel (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        csr_enable,
    input  wire [12:0] csr_delay,
    input  wire [ 8:0] csr_sched_part,
    input  wire [47:0] cal_time,
    input  wire        cal_locked,
    input  wire        cal_sf_start,
    input  wire        arr_valid,
    input  wire [ 1:0] arr_plane,
    input  wire [23:0] arr_ts,
    output wire        arr_ok,
    output wire [ 5:0] arr_drop,
    output wire [23:0] arr_rel,
    input  wire        enq_valid,
    input  wire [ 1:0] enq_plane,
    input  wire [ 8:0] enq_addr,
    input  wire [23:0] enq_rel,
    output wire        rel_valid,
    output wire [ 8:0] rel_addr,
    output wire [ 1:0] rel_plane,
    output wire        rel_drop,
    output wire        rel_mismatch,
    output wire        rel_stepped,
    output wire [ 9:0] sched_cells,
    output wire        chk_parity,
    output wire        chk_relcmp,
    output wire        chk_tvec,
    input  wire        sm_latent,
    input  wire        sm_tv_req
);

  // Shared constants, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // rel_valid leaves a flop RSF_SCHED_LEAD + 2 cycles before T, so the
  // decision is taken one cycle earlier still.
  localparam integer RelLeadInt = RSF_SCHED_LEAD + 3;
  localparam [RSF_TS_W-1:0] RelLead = RelLeadInt[RSF_TS_W-1:0];
  localparam integer MinAheadInt = 8;
  localparam integer CloseLimitInt = MinAheadInt - 1;
  localparam [RSF_TS_W-1:0] CloseLimit = CloseLimitInt[RSF_TS_W-1:0];
  localparam integer FarMarginInt = 64;
  localparam integer CountW = RSF_D_W;
  localparam integer FarW = RSF_D_W + 1;
  localparam [FarW-1:0] FarMargin = FarMarginInt[FarW-1:0];
  localparam integer PartCntW = 10;
  localparam integer QueueCntW = RSF_ROB_AW + 1;
  localparam integer LinkW = RSF_ROB_AW + RSF_TS_W + 1;
  localparam integer NumAdd = 7;
  localparam integer NumPlaneErr = 6;

  // Admission drop bits
  localparam integer DropLate = 0;
  localparam integer DropClose = 1;
  localparam integer DropFar = 2;
  localparam integer DropPartFull = 3;
  localparam integer DropOrder = 4;
  localparam integer DropUnlocked = 5;

  wire [                  RSF_TS_W-1:0] now;
  wire [                    NumAdd-1:0] add_err;
  wire [                    NumAdd-1:0] add_done_unused;

  // Superframe bookkeeping
  wire [                  RSF_TS_W-1:0] neg_boundary_q;
  wire [                   RSF_D_W-1:0] delay_prev_q;
  wire [                           1:0] sf_err;

  // Admission, first stage
  wire [                  RSF_TS_W-1:0] side_diff;
  wire                                  stamp_in_new;
  wire [                   RSF_D_W-1:0] delay_used;
  wire [                      FarW-1:0] far_limit;
  wire [                  RSF_TS_W-1:0] rel_new;
  wire [                  RSF_TS_W-1:0] rel_old;
  wire [                  RSF_TS_W-1:0] rel_time;
  wire [                  RSF_TS_W-1:0] gap_m1;
  wire                                  is_overlap;
  wire                                  adm_valid_q;
  wire [               RSF_PLANE_W-1:0] adm_plane_q;
  wire [                  RSF_TS_W-1:0] adm_rel_q;
  wire [                      FarW-1:0] adm_far_q;
  wire                                  adm_overlap_q;
  wire [                           1:0] adm_err;

  // Admission, second stage
  wire [                  RSF_TS_W-1:0] ahead_m1;
  wire [                  RSF_TS_W-1:0] order_m1;
  wire [                  RSF_TS_W-1:0] last_rel_sel;
  wire                                  last_live_sel;
  wire                                  is_unlocked;
  wire                                  is_late;
  wire                                  is_close;
  wire                                  is_far;
  wire                                  is_order;
  wire                                  is_part_full;
  reg  [                           5:0] drop_reason;
  wire                                  accept;
  wire                                  out_ok_q;
  wire [                           5:0] out_drop_q;
  wire [                  RSF_TS_W-1:0] out_rel_q;
  wire [                           1:0] out_err;

  // Partition count
  wire [                  PartCntW-1:0] part_q;
  wire [                  PartCntW-1:0] part_d;
  wire                                  part_err;

  // Per-plane state and results
  wire [   RSF_NUM_PLANES*RSF_TS_W-1:0] last_rel_bus;
  wire [            RSF_NUM_PLANES-1:0] last_live;
  wire [            RSF_NUM_PLANES-1:0] direct_bus;
  wire [ RSF_NUM_PLANES*RSF_ROB_AW-1:0] head_addr_bus;
  wire [ RSF_NUM_PLANES*RSF_ROB_AW-1:0] tail_addr_bus;
  wire [            RSF_NUM_PLANES-1:0] near_due;
  wire [            RSF_NUM_PLANES-1:0] queue_more;
  wire [            RSF_NUM_PLANES-1:0] cmp_eq_hit;
  wire [            RSF_NUM_PLANES-1:0] cmp_cd_hit;
  wire [            RSF_NUM_PLANES-1:0] plane_late;
  wire [            RSF_NUM_PLANES-1:0] plane_due;
  wire [            RSF_NUM_PLANES-1:0] pop;
  wire [            RSF_NUM_PLANES-1:0] fetch_ret;
  wire [RSF_NUM_PLANES*NumPlaneErr-1:0] plane_err;
  reg  [               RSF_PLANE_W-1:0] sel_plane;
  reg                                   sel_any;
  wire [                  RSF_TS_W-1:0] lead_sum;
  wire                                  lead_use;

  // Link RAM
  wire                                  append;
  wire [                RSF_ROB_AW-1:0] append_at;
  wire [                     LinkW-1:0] link_wdata;
  wire                                  fetch;
  wire [                RSF_ROB_AW-1:0] fetch_at;
  wire [                     LinkW-1:0] link_rdata;
  wire [                     LinkW-1:0] link_a_rdata;
  wire                                  fetch_valid_q;
  wire [               RSF_PLANE_W-1:0] fetch_plane_q;
  wire                                  fetch_err;
  wire                                  link_bad;
  wire                                  link_bad_q;
  wire                                  link_bad_err;
  wire [                RSF_ROB_AW-1:0] fetch_next;
  wire [                  RSF_TS_W-1:0] fetch_rel;

  // Release event
  wire                                  sel_late;
  wire                                  sel_mismatch;
  wire [    RSF_ROB_AW+RSF_PLANE_W+3:0] event_d;
  wire [    RSF_ROB_AW+RSF_PLANE_W+3:0] event_q;
  wire                                  event_err;

  assign now = cal_time[RSF_TS_W-1:0];

  // superframe of a stamp
  // cal_time already holds the boundary time in the cycle of cal_sf_start,
  // while csr_delay still holds the D of the superframe that just ended.
  rsf_preg #(
      .WIDTH(RSF_TS_W)
  ) u_neg_boundary (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (cal_sf_start),
      .d    (~now + 1'b1),
      .q    (neg_boundary_q),
      .err  (sf_err[0])
  );

  rsf_preg #(
      .WIDTH(RSF_D_W)
  ) u_delay_prev (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (cal_sf_start),
      .d    (csr_delay),
      .q    (delay_prev_q),
      .err  (sf_err[1])
  );

  rsf_tsadd_chk u_add_side (
      .clk      (clk),
      .rst_n    (rst_n),
      .lat      (sm_latent),
      .use_valid(arr_valid),
      .a        (arr_ts),
      .b        (neg_boundary_q),
      .sum      (side_diff),
      .tv_req   (sm_tv_req),
      .err      (add_err[0]),
      .tv_done  (add_done_unused[0])
  );

  assign stamp_in_new = ~side_diff[RSF_TS_W-1];
  assign delay_used   = stamp_in_new ? csr_delay : delay_prev_q;
  assign far_limit    = {1'b0, delay_used} + FarMargin;

  // release time, both candidates in parallel
  rsf_tsadd_chk u_add_rel_new (
      .clk      (clk),
      .rst_n    (rst_n),
      .lat      (sm_latent),
      .use_valid(arr_valid),
      .a        (arr_ts),
      .b        ({{(RSF_TS_W - RSF_D_W) {1'b0}}, csr_delay}),
      .sum      (rel_new),
      .tv_req   (sm_tv_req),
      .err      (add_err[1]),
      .tv_done  (add_done_unused[1])
  );

  rsf_tsadd_chk u_add_rel_old (
      .clk      (clk),
      .rst_n    (rst_n),
      .lat      (sm_latent),
      .use_valid(arr_valid),
      .a        (arr_ts),
      .b        ({{(RSF_TS_W - RSF_D_W) {1'b0}}, delay_prev_q}),
      .sum      (rel_old),
      .tv_req   (sm_tv_req),
      .err      (add_err[2]),
      .tv_done  (add_done_unused[2])
  );

  assign rel_time = stamp_in_new ? rel_new : rel_old;

  // Old D less new D less one. A new-D cell overlaps the old D's releases
  // when its stamp is at most that far past the boundary. This keeps the
  // overlap test one adder deep, next to the stamp's own adder.
  rsf_tsadd_chk u_add_overlap (
      .clk      (clk),
      .rst_n    (rst_n),
      .lat      (sm_latent),
      .use_valid(arr_valid),
      .a        ({{(RSF_TS_W - RSF_D_W) {1'b0}}, delay_prev_q}),
      .b        (~{{(RSF_TS_W - RSF_D_W) {1'b0}}, csr_delay}),
      .sum      (gap_m1),
      .tv_req   (sm_tv_req),
      .err      (add_err[6]),
      .tv_done  (add_done_unused[6])
  );

  assign is_overlap = stamp_in_new & ~gap_m1[RSF_TS_W-1] & ~(|side_diff[RSF_TS_W-1:RSF_D_W]) &
                      (side_diff[RSF_D_W-1:0] <= gap_m1[RSF_D_W-1:0]);

  // first stage register
  rsf_preg #(
      .WIDTH(1)
  ) u_adm_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (arr_valid),
      .q    (adm_valid_q),
      .err  (adm_err[0])
  );

  rsf_preg #(
      .WIDTH(RSF_PLANE_W + RSF_TS_W + FarW + 1)
  ) u_adm (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (arr_valid),
      .d    ({arr_plane, rel_time, far_limit, is_overlap}),
      .q    ({adm_plane_q, adm_rel_q, adm_far_q, adm_overlap_q}),
      .err  (adm_err[1])
  );

  // distance ahead, less one
  rsf_tsadd_chk u_add_ahead (
      .clk      (clk),
      .rst_n    (rst_n),
      .lat      (sm_latent),
      .use_valid(adm_valid_q),
      .a        (adm_rel_q),
      .b        (~now),
      .sum      (ahead_m1),
      .tv_req   (sm_tv_req),
      .err      (add_err[3]),
      .tv_done  (add_done_unused[3])
  );

  // against the plane's last admitted release time, less one
  assign last_rel_sel  = last_rel_bus[adm_plane_q*RSF_TS_W+:RSF_TS_W];
  assign last_live_sel = last_live[adm_plane_q];

  rsf_tsadd_chk u_add_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .lat      (sm_latent),
      .use_valid(adm_valid_q),
      .a        (adm_rel_q),
      .b        (~last_rel_sel),
      .sum      (order_m1),
      .tv_req   (sm_tv_req),
      .err      (add_err[4]),
      .tv_done  (add_done_unused[4])
  );

  // admission checks
  assign is_unlocked = ~cal_locked | ~csr_enable;
  assign is_late = ahead_m1[RSF_TS_W-1];
  assign is_close = ~is_late & (ahead_m1 < CloseLimit);
  assign is_far = ~is_late & ((|ahead_m1[RSF_TS_W-2:FarW]) | (ahead_m1[FarW-1:0] >= adm_far_q));
  assign is_order = (last_live_sel & order_m1[RSF_TS_W-1]) | adm_overlap_q;
  assign is_part_full = part_q >= {1'b0, csr_sched_part};

  always @* begin
    drop_reason = 6'd0;
    if (is_unlocked) begin
      drop_reason[DropUnlocked] = 1'b1;
    end else if (is_late) begin
      drop_reason[DropLate] = 1'b1;
    end else if (is_close) begin
      drop_reason[DropClose] = 1'b1;
    end else if (is_far) begin
      drop_reason[DropFar] = 1'b1;
    end else if (is_order) begin
      drop_reason[DropOrder] = 1'b1;
    end else if (is_part_full) begin
      drop_reason[DropPartFull] = 1'b1;
    end
  end

  assign accept = adm_valid_q & ~(|drop_reason);

  // decision register
  rsf_preg #(
      .WIDTH(7)
  ) u_out (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({accept, drop_reason & {6{adm_valid_q}}}),
      .q    ({out_ok_q, out_drop_q}),
      .err  (out_err[0])
  );

  rsf_preg #(
      .WIDTH(RSF_TS_W)
  ) u_out_rel (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (accept),
      .d    (adm_rel_q),
      .q    (out_rel_q),
      .err  (out_err[1])
  );

  assign arr_ok   = out_ok_q;
  assign arr_drop = out_drop_q;
  assign arr_rel  = out_rel_q;

  // partition count
  assign part_d   = part_q + {{(PartCntW - 1) {1'b0}}, accept} - {{(PartCntW - 1) {1'b0}}, sel_any};

  rsf_preg #(
      .WIDTH(PartCntW)
  ) u_part (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (part_d),
      .q    (part_q),
      .err  (part_err)
  );

  assign sched_cells = part_q;

  // timebase plus lead, compare (a)
  // The adder is needed only while a head is being loaded or is one cycle
  // from its release, so test vectors also get through under traffic.
  assign lead_use = |near_due;

  rsf_tsadd_chk u_add_lead (
      .clk      (clk),
      .rst_n    (rst_n),
      .lat      (sm_latent),
      .use_valid(lead_use),
      .a        (now),
      .b        (RelLead),
      .sum      (lead_sum),
      .tv_req   (sm_tv_req),
      .err      (add_err[5]),
      .tv_done  (add_done_unused[5])
  );

  // fetch return from the link RAM
  assign link_bad = fetch_valid_q & (^link_rdata);
  assign {fetch_next, fetch_rel} = link_rdata[LinkW-2:0];

  // per-plane queues
  genvar plane;
  generate
    for (plane = 0; plane < RSF_NUM_PLANES; plane = plane + 1) begin : g_plane
      wire                  enq_here;
      wire                  arr_here;
      wire [ QueueCntW-1:0] queued_q;
      wire [ QueueCntW-1:0] queued_d;
      wire [ QueueCntW-1:0] held_q;
      wire [ QueueCntW-1:0] held_d;
      wire [  RSF_TS_W-1:0] last_rel_q;
      wire                  direct_load;
      wire                  any_load;
      wire [RSF_ROB_AW-1:0] tail_q;
      wire                  valid_q;
      wire                  armed_q;
      wire                  overdue_q;
      wire [RSF_ROB_AW-1:0] addr_q;
      wire [  RSF_TS_W-1:0] rel_q;
      wire [    CountW-1:0] count_q;
      reg  [           2:0] flags_d;
      reg  [RSF_ROB_AW-1:0] addr_d;
      reg  [  RSF_TS_W-1:0] rel_d;
      reg  [    CountW-1:0] count_d;
      wire                  reload;
      wire [  RSF_TS_W-1:0] count_calc;
      wire                  count_range_bad;
      wire [    CountW-1:0] count_now;

      assign enq_here = enq_valid & (enq_plane == plane);
      assign arr_here = accept & (adm_plane_q == plane);

      // cells in the list, and admitted but not yet released
      assign queued_d = queued_q + {{(QueueCntW - 1) {1'b0}}, enq_here} -
                        {{(QueueCntW - 1) {1'b0}}, pop[plane]};
      assign held_d = held_q + {{(QueueCntW - 1) {1'b0}}, arr_here} -
                      {{(QueueCntW - 1) {1'b0}}, pop[plane]};

      rsf_preg #(
          .WIDTH(2 * QueueCntW)
      ) u_counts (
          .clk  (clk),
          .rst_n(rst_n),
          .lat  (sm_latent),
          .en   (1'b1),
          .d    ({queued_d, held_d}),
          .q    ({queued_q, held_q}),
          .err  (plane_err[plane*NumPlaneErr+0])
      );

      rsf_preg #(
          .WIDTH(RSF_TS_W)
      ) u_last_rel (
          .clk  (clk),
          .rst_n(rst_n),
          .lat  (sm_latent),
          .en   (arr_here),
          .d    (adm_rel_q),
          .q    (last_rel_q),
          .err  (plane_err[plane*NumPlaneErr+1])
      );

      assign last_rel_bus[plane*RSF_TS_W+:RSF_TS_W] = last_rel_q;
      assign last_live[plane] = held_q != {QueueCntW{1'b0}};

      // A cell that finds its list empty, counting a pop in the same cycle,
      // becomes head at once. Otherwise it is linked behind the tail. rob
      // must enqueue in the cycle of arr_ok or the next, or a cell admitted
      // 8 cycles ahead reaches the head too late and is dropped as late.
      assign direct_load = enq_here &
          ((queued_q == {QueueCntW{1'b0}}) | (pop[plane] & (queued_q == 1)));
      assign direct_bus[plane] = direct_load;
      assign queue_more[plane] = queued_q > 1;

      rsf_preg #(
          .WIDTH(RSF_ROB_AW)
      ) u_tail (
          .clk  (clk),
          .rst_n(rst_n),
          .lat  (sm_latent),
          .en   (enq_here),
          .d    (enq_addr),
          .q    (tail_q),
          .err  (plane_err[plane*NumPlaneErr+2])
      );

      assign tail_addr_bus[plane*RSF_ROB_AW+:RSF_ROB_AW] = tail_q;

      // head compares
      // A head is (re)loaded in its first cycle and at every superframe
      // start, because a load value can step the timebase even on the grid.
      // In such a cycle the countdown comes from its own subtractor.
      assign reload = valid_q & (~armed_q | cal_sf_start);
      assign count_calc = rel_q - now - RelLead;
      assign count_range_bad = reload & (|count_calc[RSF_TS_W-1:CountW]);
      assign count_now = reload ? count_calc[CountW-1:0] : count_q;

      assign cmp_eq_hit[plane] = valid_q & lead_use & (lead_sum == rel_q);
      assign cmp_cd_hit[plane] = valid_q & ~count_range_bad & (count_now == {CountW{1'b0}});
      assign plane_late[plane] = valid_q & (overdue_q | count_range_bad);
      assign plane_due[plane] = plane_late[plane] | cmp_eq_hit[plane] | cmp_cd_hit[plane];

      assign near_due[plane] = valid_q & (reload | (count_q < 2));
      assign head_addr_bus[plane*RSF_ROB_AW+:RSF_ROB_AW] = addr_q;

      // head update {valid, armed, overdue}
      assign any_load = direct_load | fetch_ret[plane];

      always @* begin
        flags_d = {valid_q, valid_q, overdue_q | (plane_due[plane] & ~pop[plane])};
        addr_d  = addr_q;
        rel_d   = rel_q;
        count_d = count_now - 1'b1;
        if (pop[plane]) begin
          flags_d = 3'b000;
        end
        if (fetch_ret[plane]) begin
          flags_d = 3'b100;
          addr_d  = fetch_next;
          rel_d   = fetch_rel;
        end else if (direct_load) begin
          flags_d = 3'b100;
          addr_d  = enq_addr;
          rel_d   = enq_rel;
        end
      end

      rsf_preg #(
          .WIDTH(3)
      ) u_flags (
          .clk  (clk),
          .rst_n(rst_n),
          .lat  (sm_latent),
          .en   (1'b1),
          .d    (flags_d),
          .q    ({valid_q, armed_q, overdue_q}),
          .err  (plane_err[plane*NumPlaneErr+3])
      );

      rsf_preg #(
          .WIDTH(RSF_ROB_AW + RSF_TS_W)
      ) u_head (
          .clk  (clk),
          .rst_n(rst_n),
          .lat  (sm_latent),
          .en   (any_load),
          .d    ({addr_d, rel_d}),
          .q    ({addr_q, rel_q}),
          .err  (plane_err[plane*NumPlaneErr+4])
      );

      rsf_preg #(
          .WIDTH(CountW)
      ) u_count (
          .clk  (clk),
          .rst_n(rst_n),
          .lat  (sm_latent),
          .en   (1'b1),
          .d    (count_d),
          .q    (count_q),
          .err  (plane_err[plane*NumPlaneErr+5])
      );
    end
  endgenerate

  // One head leaves per cycle. Another head due in the same cycle is marked
  // overdue and dropped as late in a later cycle, never released late.
  integer index;
  always @* begin
    sel_any   = 1'b0;
    sel_plane = {RSF_PLANE_W{1'b0}};
    for (index = RSF_NUM_PLANES - 1; index >= 0; index = index - 1) begin
      if (plane_due[index]) begin
        sel_any   = 1'b1;
        sel_plane = index[RSF_PLANE_W-1:0];
      end
    end
  end

  generate
    for (plane = 0; plane < RSF_NUM_PLANES; plane = plane + 1) begin : g_pop
      assign pop[plane] = sel_any & (sel_plane == plane);
      assign fetch_ret[plane] = fetch_valid_q & (fetch_plane_q == plane);
    end
  endgenerate

  // link RAM, port A appends and port B fetches the next head
  assign append = enq_valid & ~direct_bus[enq_plane];
  assign append_at = tail_addr_bus[enq_plane*RSF_ROB_AW+:RSF_ROB_AW];
  assign link_wdata = {(^{enq_addr, enq_rel}) ^ sm_latent, enq_addr, enq_rel};
  assign fetch = sel_any & queue_more[sel_plane];
  assign fetch_at = head_addr_bus[sel_plane*RSF_ROB_AW+:RSF_ROB_AW];

  rsf_ram_2p #(
      .DEPTH (RSF_ROB_CELLS),
      .WIDTH (LinkW),
      .ADDR_W(RSF_ROB_AW)
  ) u_link_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .a_en   (append),
      .a_we   (1'b1),
      .a_addr (append_at),
      .a_wdata(link_wdata),
      .a_rdata(link_a_rdata),
      .b_en   (fetch),
      .b_we   (1'b0),
      .b_addr (fetch_at),
      .b_wdata({LinkW{1'b0}}),
      .b_rdata(link_rdata)
  );

  rsf_preg #(
      .WIDTH(1 + RSF_PLANE_W)
  ) u_fetch (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({fetch, sel_plane}),
      .q    ({fetch_valid_q, fetch_plane_q}),
      .err  (fetch_err)
  );

  rsf_preg #(
      .WIDTH(1)
  ) u_link_bad (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (link_bad),
      .q    (link_bad_q),
      .err  (link_bad_err)
  );

  // release event {valid, drop, mismatch, stepped, plane, addr}
  assign sel_late = plane_late[sel_plane];
  assign sel_mismatch = ~sel_late & (cmp_eq_hit[sel_plane] ^ cmp_cd_hit[sel_plane]);
  assign event_d = {
    sel_any,
    sel_any & (sel_late | sel_mismatch),
    sel_any & sel_mismatch,
    sel_any & sel_late,
    sel_plane,
    head_addr_bus[sel_plane*RSF_ROB_AW+:RSF_ROB_AW]
  };

  rsf_preg #(
      .WIDTH(RSF_ROB_AW + RSF_PLANE_W + 4)
  ) u_event (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    (event_d),
      .q    (event_q),
      .err  (event_err)
  );

  assign {rel_valid, rel_drop, rel_mismatch, rel_stepped, rel_plane, rel_addr} = event_q;

  // Port A only writes, the upper timebase is not needed and the
  // test-vector handshake is paced by rsf_sm.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bits = ^{link_a_rdata, cal_time[RSF_TIME_W-1:RSF_TS_W], add_done_unused};
  /* verilator lint_on UNUSEDSIGNAL */

  // checkers
  assign chk_parity = (|plane_err) | (|sf_err) | (|adm_err) | (|out_err) | part_err | fetch_err |
                      link_bad_q | link_bad_err | event_err;
  assign chk_relcmp = rel_mismatch;
  assign chk_tvec = |add_err;

endmodule
