// Plane-order loss check of the resequencer.
// We keep the newest stamp of every (source, plane) in one table per plane,
// with the transmit mask each source announced and the planes it is still
// draining, and answer two cycles after a query whether every plane that
// carries the source's traffic has delivered a stamp after the given one. A
// restart shuts the source's planes until a normal control cell of the new
// life comes through each, and a stamp not renewed for two sweeps is
// forgotten.
module rsf_rob_loss (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        lat,
    input  wire        take_valid,
    input  wire [ 3:0] take_src,
    input  wire [ 1:0] take_plane,
    input  wire        data_valid,
    input  wire [ 3:0] data_src,
    input  wire [ 1:0] data_plane,
    input  wire [23:0] data_ts,
    input  wire        stamp_valid,
    input  wire [ 3:0] stamp_src,
    input  wire [ 1:0] stamp_plane,
    input  wire [23:0] stamp_ts,
    input  wire        stamp_close,
    input  wire [ 3:0] stamp_up_mask,
    input  wire        peer_upd_valid,
    input  wire [ 3:0] peer_upd_peer,
    input  wire [ 3:0] peer_upd_tx_mask,
    input  wire        peer_upd_restart,
    input  wire [ 3:0] plane_up,
    input  wire        query_valid,
    input  wire [ 3:0] query_src,
    input  wire [23:0] query_ts,
    output wire        lost,
    output wire        decidable,
    output wire        ecc_single,
    output wire        ecc_double_q,
    input  wire        tv_req,
    output wire        tv_err,
    output wire        err
);

  localparam integer Sources = 16;
  localparam integer Planes = 4;
  localparam integer TsW = 24;
  localparam integer Pairs = Sources * Planes;
  localparam integer StampW = 4 + 2 + TsW;
  localparam integer EntryW = 1 + StampW;
  localparam integer TableDepth = 64;
  localparam [TsW-1:0] HalfLess = 24'h7F_FFFF;
  localparam integer SweepW = 21;

  wire    [        EntryW-1:0] queued;
  wire                         queue_empty;
  wire                         queue_full;
  wire    [               2:0] queue_count;
  wire                         queue_pop;
  wire                         queue_err;
  wire    [               2:0] stale_q;
  wire    [               2:0] stale_d;
  wire                         stale_err;
  wire                         taken_shut_q;
  wire                         taken_err;
  wire    [               3:0] write_src;
  wire    [               1:0] write_plane;
  wire    [           TsW-1:0] write_ts;
  wire                         write_valid;
  wire                         write_held;
  wire    [        Planes-1:0] table_write;
  wire    [         Pairs-1:0] shut_q;
  reg     [         Pairs-1:0] shut_d;
  wire                         shut_err;
  wire                         forget;
  wire                         reopen;
  wire    [        SweepW-1:0] sweep_count_q;
  wire                         sweep;
  wire                         sweep_err;
  wire    [         Pairs-1:0] known_q;
  wire    [         Pairs-1:0] touched_q;
  reg     [         Pairs-1:0] known_d;
  reg     [         Pairs-1:0] touched_d;
  wire                         age_err;
  wire    [        Planes-1:0] wait_known_q;
  wire    [        Planes-1:0] check_known_q;
  wire    [    Planes*TsW-1:0] newest;
  wire    [        Planes-1:0] written;
  wire    [        Planes-1:0] table_single;
  wire    [        Planes-1:0] table_double_q;
  wire    [        Planes-1:0] table_err;
  wire    [Sources*Planes-1:0] mask_q;
  wire    [Sources*Planes-1:0] drain_q;
  reg     [Sources*Planes-1:0] mask_d;
  reg     [Sources*Planes-1:0] drain_d;
  wire    [       Sources-1:0] mask_err;
  wire                         seen_valid_q;
  wire    [               3:0] seen_src_q;
  wire    [               1:0] seen_plane_q;
  wire                         seen_close_q;
  wire    [        Planes-1:0] seen_up_q;
  wire                         seen_err;
  reg     [        Planes-1:0] seen_up;
  reg     [        Planes-1:0] closing;
  integer                      src_index;
  wire                         check_valid_q;
  wire    [               3:0] check_src_q;
  wire    [           TsW-1:0] check_ts_q;
  wire                         wait_valid_q;
  wire    [               3:0] wait_src_q;
  wire    [           TsW-1:0] wait_ts_q;
  wire                         wait_err;
  wire    [        Planes-1:0] carry;
  wire    [        Planes-1:0] past;
  wire    [        Planes-1:0] add_err;
  wire    [        Planes-1:0] add_done_unused;

  // Restart gate per (source, plane)
  // An accepted announcement forgets the source's stamps and shuts all four
  // planes. A plane opens again with the source's first normal control cell
  // taken in on it, because the plane delivers in order and so no cell of the
  // old life can follow that cell there. Stamps of the old life can read as
  // later than anything of the new life, which is why none may be written.
  assign forget = peer_upd_valid & peer_upd_restart;
  assign reopen = peer_upd_valid & ~peer_upd_restart & seen_valid_q & ~seen_close_q &
                  (seen_src_q == peer_upd_peer);

  always @* begin
    shut_d = shut_q;
    if (forget) begin
      shut_d[peer_upd_peer*Planes+:Planes] = {Planes{1'b1}};
    end
    if (reopen) begin
      shut_d[{peer_upd_peer, seen_plane_q}] = 1'b0;
    end
  end

  rsf_preg #(
      .WIDTH(Pairs)
  ) u_shut (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (shut_d),
      .q    (shut_q),
      .err  (shut_err)
  );

  // Stamps are judged by the gate when they come in and not when they are
  // written. The credit cell ahead of the reopening control cell can still
  // sit in the input stage of rob, and a control stamp can wait in the queue,
  // until after the plane has opened. Any announcement in between drops them.
  rsf_preg #(
      .WIDTH(1)
  ) u_taken (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (take_valid ? shut_d[{take_src, take_plane}] : (taken_shut_q | forget)),
      .q    (taken_shut_q),
      .err  (taken_err)
  );

  // A control stamp waits here only when a data cell takes the write port
  rsf_fifo #(
      .WIDTH(EntryW),
      .DEPTH(4),
      .CNT_W(3)
  ) u_queue (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .push (stamp_valid),
      .wdata({shut_d[{stamp_src, stamp_plane}], stamp_src, stamp_plane, stamp_ts}),
      .pop  (queue_pop),
      .rdata(queued),
      .full (queue_full),
      .empty(queue_empty),
      .count(queue_count),
      .err  (queue_err)
  );

  // queued stamps left from before the last announcement
  assign stale_d = forget ? (queue_count - {2'b00, queue_pop}) :
                   (stale_q - {2'b00, queue_pop & (stale_q != 3'd0)});

  rsf_preg #(
      .WIDTH(3)
  ) u_stale (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (stale_d),
      .q    (stale_q),
      .err  (stale_err)
  );

  assign queue_pop = ~queue_empty & ~data_valid;
  assign write_valid = data_valid | queue_pop;
  assign write_src = data_valid ? data_src : queued[StampW-1-:4];
  assign write_plane = data_valid ? data_plane : queued[TsW+:2];
  assign write_ts = data_valid ? data_ts : queued[TsW-1:0];
  assign write_held = forget | (data_valid ? taken_shut_q : (queued[StampW] | (stale_q != 3'd0)));

  // Stamp age
  // Every 2^21 cycles the stamps not written since the previous sweep are
  // forgotten, so none older than 2^22 cycles is compared. An older one could
  // read as later than a new cell modulo 2^24 after a long outage of the
  // plane. A forgotten stamp is after no cell, as one never written.
  rsf_preg #(
      .WIDTH(SweepW)
  ) u_sweep (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (sweep_count_q + 1'b1),
      .q    (sweep_count_q),
      .err  (sweep_err)
  );

  assign sweep = &sweep_count_q;

  always @* begin
    known_d   = known_q;
    touched_d = touched_q;
    if (sweep) begin
      known_d   = known_q & touched_q;
      touched_d = {Pairs{1'b0}};
    end
    if (write_valid && !write_held) begin
      known_d[{write_src, write_plane}]   = 1'b1;
      touched_d[{write_src, write_plane}] = 1'b1;
    end
    if (forget) begin
      known_d[peer_upd_peer*Planes+:Planes]   = {Planes{1'b0}};
      touched_d[peer_upd_peer*Planes+:Planes] = {Planes{1'b0}};
    end
  end

  rsf_preg #(
      .WIDTH(2 * Pairs)
  ) u_age (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({touched_d, known_d}),
      .q    ({touched_q, known_q}),
      .err  (age_err)
  );

  // The question waits for its stamps. The known bits are taken with the
  // table read, so a write in between cannot lend an aged stamp a new bit.
  rsf_preg #(
      .WIDTH(2 * (1 + 4 + TsW + Planes))
  ) u_wait (
      .clk(clk),
      .rst_n(rst_n),
      .lat(lat),
      .en(1'b1),
      .d({
        wait_valid_q,
        wait_src_q,
        wait_ts_q,
        wait_known_q,
        query_valid,
        query_src,
        query_ts,
        known_q[query_src*Planes+:Planes]
      }),
      .q({
        check_valid_q,
        check_src_q,
        check_ts_q,
        check_known_q,
        wait_valid_q,
        wait_src_q,
        wait_ts_q,
        wait_known_q
      }),
      .err(wait_err)
  );

  // Each control cell is seen here one cycle before crd reports its masks,
  // so we keep its up mask and close flag for that cycle. The up mask is
  // taken as all planes when the two do not pair up, which can only keep a
  // plane waiting longer.
  rsf_preg #(
      .WIDTH(1 + 4 + 2 + 1 + Planes)
  ) u_seen (
      .clk(clk),
      .rst_n(rst_n),
      .lat(lat),
      .en(1'b1),
      .d({
        stamp_valid,
        stamp_src & {4{stamp_valid}},
        stamp_plane & {2{stamp_valid}},
        stamp_close & stamp_valid,
        stamp_up_mask & {Planes{stamp_valid}}
      }),
      .q({seen_valid_q, seen_src_q, seen_plane_q, seen_close_q, seen_up_q}),
      .err(seen_err)
  );

  // A plane that leaves a source's mask while up at both ends drains until
  // the source's close cell arrives on it or it goes down here
  always @* begin
    mask_d  = mask_q;
    drain_d = drain_q;
    for (src_index = 0; src_index < Sources; src_index = src_index + 1) begin
      seen_up = (seen_valid_q && seen_src_q == src_index[3:0]) ? seen_up_q : {Planes{1'b1}};
      closing = (seen_valid_q && seen_close_q && seen_src_q == src_index[3:0]) ?
          ({{(Planes - 1) {1'b0}}, 1'b1} << seen_plane_q) : {Planes{1'b0}};
      if (peer_upd_valid && peer_upd_peer == src_index[3:0]) begin
        mask_d[src_index*Planes+:Planes] = peer_upd_tx_mask;
        drain_d[src_index*Planes+:Planes] =
            (drain_q[src_index*Planes+:Planes] |
             (mask_q[src_index*Planes+:Planes] & ~peer_upd_tx_mask)) &
            ~peer_upd_tx_mask & seen_up;
      end
      drain_d[src_index*Planes+:Planes] = drain_d[src_index*Planes+:Planes] & ~closing & plane_up;
    end
  end

  genvar s;
  genvar p;
  generate
    // newest stamp per (source, plane), one table per plane
    for (p = 0; p < Planes; p = p + 1) begin : g_table
      assign table_write[p] = write_valid && !write_held && write_plane == p;

      rsf_rob_tab #(
          .DATA_W(TsW),
          .ADDR_W(6),
          .DEPTH (TableDepth)
      ) u_newest (
          .clk          (clk),
          .rst_n        (rst_n),
          .lat          (lat),
          .read_en      (query_valid),
          .read_addr    ({2'b00, query_src}),
          .write_en     (table_write[p]),
          .write_addr   ({2'b00, write_src}),
          .write_data   (write_ts),
          .clear_en     (forget),
          .clear_addr   ({2'b00, peer_upd_peer}),
          .read_data    (newest[p*TsW+:TsW]),
          .read_known   (written[p]),
          .read_single  (table_single[p]),
          .read_double_q(table_double_q[p]),
          .err          (table_err[p])
      );
    end

    // announced transmit mask (all planes until the first update) and the
    // planes still draining after they left it
    for (s = 0; s < Sources; s = s + 1) begin : g_src
      rsf_preg #(
          .WIDTH      (2 * Planes),
          .RESET_VALUE({{Planes{1'b0}}, {Planes{1'b1}}})
      ) u_mask (
          .clk  (clk),
          .rst_n(rst_n),
          .lat  (lat),
          .en   (1'b1),
          .d    ({drain_d[s*Planes+:Planes], mask_d[s*Planes+:Planes]}),
          .q    ({drain_q[s*Planes+:Planes], mask_q[s*Planes+:Planes]}),
          .err  (mask_err[s])
      );
    end

    // stamp after the queried one, modulo 2^24 with the half-range rule
    for (p = 0; p < Planes; p = p + 1) begin : g_cmp
      localparam [1:0] PlaneIdx = p;
      wire [TsW-1:0] less_one;

      rsf_tsadd_chk u_after (
          .clk      (clk),
          .rst_n    (rst_n),
          .lat      (lat),
          .use_valid(check_valid_q),
          .a        (newest[p*TsW+:TsW]),
          .b        (~check_ts_q),
          .sum      (less_one),
          .tv_req   (tv_req),
          .err      (add_err[p]),
          .tv_done  (add_done_unused[p])
      );

      assign past[p] = written[p] & check_known_q[p] & ~less_one[TsW-1] & (less_one != HalfLess);
      assign carry[p] = plane_up[p] & (mask_q[{check_src_q, PlaneIdx}] | drain_q[{check_src_q, PlaneIdx}]);
    end
  endgenerate

  assign decidable = |carry;
  assign lost = decidable & (&(~carry | past));

  assign ecc_single = check_valid_q & (|table_single);
  assign ecc_double_q = |table_double_q;
  assign tv_err = |add_err;
  assign err = queue_err | wait_err | seen_err | (|table_err) | (|mask_err) | shut_err | taken_err |
               stale_err | sweep_err | age_err | (queue_full & stamp_valid);

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_loss = ^{queue_count, add_done_unused};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
