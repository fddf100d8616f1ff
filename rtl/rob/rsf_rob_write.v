// Cell write, scheduled admission and the free map of the resequencer.
// A credit cell is written when the window pipeline accepts it. A scheduled
// cell is written in the cycle it asks rsf_rob_rel, and the decision two
// cycles later either enqueues it for release or frees its address again.
// This keeps the admission adders out of the memory enables.
module rsf_rob_write (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        lat,
    input  wire        tv_req,
    input  wire        csr_enable,
    input  wire [12:0] csr_delay,
    input  wire [ 8:0] csr_sched_part,
    input  wire [47:0] cal_time,
    input  wire        cal_locked,
    input  wire        cal_sf_start,
    input  wire        x0_valid,
    input  wire        x0_sched,
    input  wire [ 1:0] x0_plane,
    input  wire [23:0] x0_ts,
    input  wire        s3_write,
    input  wire        rsm_free_valid,
    input  wire [ 8:0] rsm_free_addr,
    input  wire        flush_free,
    input  wire [ 8:0] flush_addr,
    output wire        rel_arr_valid,
    output wire        sched_full_drop,
    output wire [ 5:0] arr_drop,
    output wire        w_req,
    output wire        w_go,
    output wire [ 8:0] w_addr,
    output wire        w_pending_q,
    output wire [ 8:0] alloc_addr,
    output wire        alloc_any,
    output wire        rel_valid,
    output wire [ 8:0] rel_addr,
    output wire        rel_drop,
    output wire        rel_mismatch,
    output wire        rel_stepped,
    output wire        double_free,
    output wire        chk_parity,
    output wire        chk_relcmp,
    output wire        chk_tvec
);

  // Shared constants, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire                   w_new;
  wire [ RSF_ROB_AW-1:0] w_addr_q;
  wire                   arr_ok;
  wire [   RSF_TS_W-1:0] arr_rel;
  wire [ RSF_ROB_AW-1:0] enq_addr_q;
  wire [RSF_PLANE_W-1:0] enq_plane_q;
  wire                   sched_refused;
  wire                   rel_event;
  wire [RSF_PLANE_W-1:0] rel_plane_unused;
  wire [            9:0] sched_cells_unused;
  wire                   rel_parity;
  wire                   free_err;
  wire [            2:0] ctl_err;

  // scheduled admission
  // A scheduled cell is written in the cycle it asks rsf_rob_rel, so it asks
  // only with a free address and no release read, and the decision two
  // cycles later either enqueues it or frees its address again. This keeps
  // the admission adders out of the memory enables.
  assign rel_arr_valid   = x0_valid & x0_sched & ~w_pending_q & alloc_any & ~rel_valid;
  assign sched_full_drop = x0_valid & x0_sched & ~w_pending_q & ~alloc_any;
  assign sched_refused   = |arr_drop;

  rsf_rob_rel u_rel (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr_enable    (csr_enable),
      .csr_delay     (csr_delay),
      .csr_sched_part(csr_sched_part),
      .cal_time      (cal_time),
      .cal_locked    (cal_locked),
      .cal_sf_start  (cal_sf_start),
      .arr_valid     (rel_arr_valid),
      .arr_plane     (x0_plane),
      .arr_ts        (x0_ts),
      .arr_ok        (arr_ok),
      .arr_drop      (arr_drop),
      .arr_rel       (arr_rel),
      .enq_valid     (arr_ok),
      .enq_plane     (enq_plane_q),
      .enq_addr      (enq_addr_q),
      .enq_rel       (arr_rel),
      .rel_valid     (rel_event),
      .rel_addr      (rel_addr),
      .rel_plane     (rel_plane_unused),
      .rel_drop      (rel_drop),
      .rel_mismatch  (rel_mismatch),
      .rel_stepped   (rel_stepped),
      .sched_cells   (sched_cells_unused),
      .chk_parity    (rel_parity),
      .chk_relcmp    (chk_relcmp),
      .chk_tvec      (chk_tvec),
      .sm_latent     (lat),
      .sm_tv_req     (tv_req)
  );

  // rsf_rob_rel raises its valid for a dropped head too. Such a cell is
  // only freed, because presenting it would put it on m_axis late.
  assign rel_valid = rel_event & ~rel_drop;

  // cell write, a scheduled read of this cycle goes first
  assign w_new = s3_write | rel_arr_valid;
  assign w_req = w_new | w_pending_q;
  assign w_go = w_req & ~rel_valid;
  assign w_addr = w_pending_q ? w_addr_q : alloc_addr;

  rsf_preg #(
      .WIDTH(1)
  ) u_w (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (w_req & ~w_go),
      .q    (w_pending_q),
      .err  (ctl_err[0])
  );

  rsf_preg #(
      .WIDTH(RSF_ROB_AW)
  ) u_w_addr (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (w_new),
      .d    (alloc_addr),
      .q    (w_addr_q),
      .err  (ctl_err[1])
  );

  // Address and plane of the last write. Nothing else is written in the
  // next two cycles, because the input stage is empty in the first and
  // refills in the second, so they still belong to the scheduled cell when
  // its decision arrives.
  rsf_preg #(
      .WIDTH(RSF_ROB_AW + RSF_PLANE_W)
  ) u_enq (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (w_go),
      .d    ({w_addr, x0_plane}),
      .q    ({enq_addr_q, enq_plane_q}),
      .err  (ctl_err[2])
  );

  rsf_rob_free #(
      .CELLS (RSF_ROB_CELLS),
      .ADDR_W(RSF_ROB_AW)
  ) u_free (
      .clk        (clk),
      .rst_n      (rst_n),
      .lat        (lat),
      .alloc      (w_new),
      .alloc_addr (alloc_addr),
      .alloc_any  (alloc_any),
      .free_a     (rsm_free_valid),
      .free_a_addr(rsm_free_addr),
      .free_b     (flush_free | sched_refused),
      .free_b_addr(flush_free ? flush_addr : enq_addr_q),
      .free_c     (rel_valid | rel_drop),
      .free_c_addr(rel_addr),
      .double_free(double_free),
      .err        (free_err)
  );

  assign chk_parity = rel_parity | free_err | (|ctl_err);

  // The plane of a release and the partition count are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_write = ^{rel_plane_unused, sched_cells_unused};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
