// rsf_spr control cells kept to the planes of the offer's mask
module tb_spr_ctl_mask;

  `include "lib_tb_check.svh"

  localparam int Planes = 4;
  localparam int SlotCycles = 18;
  localparam int CellBeats = 18;
  localparam int TakeLimit = 300;
  localparam logic [1:0] KindCtrl = 2'd2;
  localparam logic [3:0] EpId = 4'd0;
  localparam logic [3:0] Peer = 4'd1;

  logic         clk;
  logic         rst_n;
  logic [127:0] pl_tx_data;
  logic [  3:0] pl_tx_valid;
  logic [  3:0] pl_tx_credit;
  logic [127:0] pl_rx_data;
  logic [  3:0] pl_rx_valid;
  logic [  3:0] pl_rx_credit;
  logic [ 47:0] cal_time;
  logic [  4:0] cal_phase;
  logic [  9:0] cal_slot;
  logic         crd_ctl_valid;
  logic [  3:0] crd_ctl_plane_mask;
  logic         crd_ctl_refresh;
  logic [495:0] crd_ctl_payload;
  logic         spr_ctl_ready;
  logic [  3:0] peer_rx_mask;
  logic [  3:0] spr_plane_up;
  logic [  3:0] spr_plane_active;
  logic [  6:0] spr_chk;

  /* verilator lint_off UNUSEDSIGNAL */
  logic         spr_pop_valid;
  logic [  5:0] spr_pop_voq;
  logic [  1:0] spr_pop_tag;
  logic         spr_go_valid;
  logic [  5:0] spr_go_voq;
  logic [  3:0] spr_plane_rx_mask;
  logic [  3:0] spr_tx_credit_wait;
  logic         spr_rx_valid;
  logic [  1:0] spr_rx_plane;
  logic [ 63:0] spr_rx_hdr;
  logic [511:0] spr_rx_data;
  logic         spr_ctl_rx_valid;
  logic [  3:0] spr_ctl_rx_src;
  logic [ 11:0] spr_ctl_rx_seq;
  logic [495:0] spr_ctl_rx_payload;
  logic         spr_stamp_valid;
  logic [  3:0] spr_stamp_src;
  logic [  1:0] spr_stamp_plane;
  logic [ 23:0] spr_stamp_ts;
  logic         spr_stamp_close;
  logic [  3:0] spr_stamp_up_mask;
  logic [  4:0] spr_drop_evt;
  logic [  3:0] spr_tx_cell_evt;
  logic [  3:0] spr_rx_cell_evt;
  logic         spr_tx_ctl_evt;
  logic         spr_rx_ctl_evt;
  /* verilator lint_on UNUSEDSIGNAL */

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Endpoint 0 of two with all four planes looped back and no data queued
  rsf_spr dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pl_tx_data          (pl_tx_data),
      .pl_tx_valid         (pl_tx_valid),
      .pl_tx_credit        (pl_tx_credit),
      .pl_rx_data          (pl_rx_data),
      .pl_rx_valid         (pl_rx_valid),
      .pl_rx_credit        (pl_rx_credit),
      .csr_enable          (1'b1),
      .csr_ep_id           (EpId),
      .csr_ep_count        (5'd2),
      .csr_peer_en         (16'h0003),
      .csr_plane_mask      (4'hF),
      .csr_class_mode      (8'h00),
      .csr_ka_period       (16'd256),
      .csr_ka_timeout      (16'd1024),
      .cal_time            (cal_time),
      .cal_phase           (cal_phase),
      .cal_slot            (cal_slot),
      .cal_realign         (1'b0),
      .cal_locked          (1'b1),
      .cal_entry           (32'h0),
      .ing_voq_nonempty    (64'h0),
      .ing_voq_sched       (64'h0),
      .ing_cell_valid      (1'b0),
      .ing_cell_tag        (2'd0),
      .ing_cell_data       (512'd0),
      .ing_cell_sop        (1'b1),
      .ing_cell_eop        (1'b1),
      .ing_cell_size       (6'd1),
      .ing_cell_uncorr     (1'b0),
      .spr_pop_valid       (spr_pop_valid),
      .spr_pop_voq         (spr_pop_voq),
      .spr_pop_tag         (spr_pop_tag),
      .spr_go_valid        (spr_go_valid),
      .spr_go_voq          (spr_go_voq),
      .crd_go_done         (1'b0),
      .crd_go_ok           (1'b0),
      .crd_go_seq          (12'd0),
      .crd_go_len          (6'd1),
      .crd_voq_elig        (64'h0),
      .crd_voq_more        (64'h0),
      .crd_quiet           (1'b0),
      .crd_peer_upd_valid  (1'b1),
      .crd_peer_upd_peer   (Peer),
      .crd_peer_upd_rx_mask(peer_rx_mask),
      .crd_peer_upd_tx_mask(4'hF),
      .crd_peer_upd_echoed (1'b1),
      .crd_peer_upd_open   (4'hF),
      .crd_ctl_valid       (crd_ctl_valid),
      .crd_ctl_peer        (Peer),
      .crd_ctl_plane_mask  (crd_ctl_plane_mask),
      .crd_ctl_refresh     (crd_ctl_refresh),
      .crd_ctl_payload     (crd_ctl_payload),
      .spr_ctl_ready       (spr_ctl_ready),
      .spr_rx_valid        (spr_rx_valid),
      .spr_rx_plane        (spr_rx_plane),
      .spr_rx_hdr          (spr_rx_hdr),
      .spr_rx_data         (spr_rx_data),
      .rob_rx_ready        (1'b1),
      .spr_ctl_rx_valid    (spr_ctl_rx_valid),
      .spr_ctl_rx_src      (spr_ctl_rx_src),
      .spr_ctl_rx_seq      (spr_ctl_rx_seq),
      .spr_ctl_rx_payload  (spr_ctl_rx_payload),
      .spr_stamp_valid     (spr_stamp_valid),
      .spr_stamp_src       (spr_stamp_src),
      .spr_stamp_plane     (spr_stamp_plane),
      .spr_stamp_ts        (spr_stamp_ts),
      .spr_stamp_close     (spr_stamp_close),
      .spr_stamp_up_mask   (spr_stamp_up_mask),
      .spr_plane_up        (spr_plane_up),
      .spr_plane_rx_mask   (spr_plane_rx_mask),
      .spr_plane_active    (spr_plane_active),
      .spr_tx_credit_wait  (spr_tx_credit_wait),
      .spr_drop_evt        (spr_drop_evt),
      .spr_tx_cell_evt     (spr_tx_cell_evt),
      .spr_rx_cell_evt     (spr_rx_cell_evt),
      .spr_tx_ctl_evt      (spr_tx_ctl_evt),
      .spr_rx_ctl_evt      (spr_rx_ctl_evt),
      .spr_chk             (spr_chk),
      .sm_kill             (1'b0),
      .sm_latent           (1'b0),
      .sm_tv_req           (1'b0)
  );

  // Timebase and slot grid
  `include "spr_grid.svh"

  // Plane loopback
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pl_rx_valid  <= '0;
      pl_rx_data   <= '0;
      pl_tx_credit <= '0;
    end else begin
      pl_rx_valid  <= pl_tx_valid;
      pl_rx_data   <= pl_tx_data;
      pl_tx_credit <= pl_rx_credit;
    end
  end

  // Offers, each with its own tag and the planes it may leave on
  typedef struct {
    logic [3:0] mask;
    logic [3:0] allowed;
    logic [3:0] rx_mask;
    longint     offered_at;
  } offer_t;

  offer_t offers[int];
  int     ctl_taken[$];
  int     tag_now = 0;
  longint cycle = 0;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && spr_ctl_ready) begin
      if (!crd_ctl_valid) fail("control cell taken with no offer");
      else ctl_taken.push_back(int'(crd_ctl_payload[15:0]));
    end
    if (rst_n && spr_chk != '0) fail($sformatf("checker flags %b", spr_chk));
  end

  // Control cells on the wire, logged at their first payload beat
  typedef struct {
    longint      start;
    int          plane;
    logic [3:0]  dest;
    logic [1:0]  kind;
    logic [11:0] seq;
    logic [31:0] word;
  } cell_t;

  cell_t wire_cells[$];
  cell_t building[Planes];
  int    beat[Planes];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat <= '{default: 0};
    end else begin
      for (int p = 0; p < Planes; p++) begin
        automatic logic [31:0] lane = pl_tx_data[32*p+:32];
        if (!pl_tx_valid[p]) begin
          beat[p] <= 0;
        end else begin
          beat[p] <= (beat[p] == CellBeats - 1) ? 0 : beat[p] + 1;
          if (beat[p] == 0) begin
            building[p].start = cycle;
            building[p].plane = p;
            building[p].dest  = lane[31:28];
            building[p].kind  = lane[21:20];
            building[p].seq   = lane[19:8];
          end else if (beat[p] == 2) begin
            building[p].word = lane;
            if (building[p].kind == KindCtrl) wire_cells.push_back(building[p]);
          end
        end
      end
    end
  end

  // Free slots passed over. A slot of a plane outside the offer's planes
  // counts when the offer was waiting at the choice (S - 1) and the plane
  // started no cell (nothing on the wire at S + 4 and S + 5).
  logic [3:0] watch;
  int         idle_run[Planes];
  int         free_skipped = 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch    <= '0;
      idle_run <= '{default: 0};
    end else begin
      for (int p = 0; p < Planes; p++) begin
        idle_run[p] <= pl_tx_valid[p] ? 0 : idle_run[p] + 1;
        if (int'(cal_phase) == (4 * p + SlotCycles - 1) % SlotCycles)
          watch[p] <= crd_ctl_valid && !spr_ctl_ready && spr_plane_active[p] &&
                      offers.exists(tag_now) && !offers[tag_now].mask[p];
        if (int'(cal_phase) == (4 * p + 5) % SlotCycles && watch[p]) begin
          if (!pl_tx_valid[p] && idle_run[p] >= 1) free_skipped <= free_skipped + 1;
          watch[p] <= 1'b0;
        end
      end
    end
  end

  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Planes a control cell may take: those of the offer that are active and
  // that the peer hears, or every active plane of the offer when the peer
  // hears none of our active planes
  function automatic logic [3:0] allowed_planes(logic [3:0] mask, logic [3:0] rx_mask,
                                                logic [3:0] active);
    logic [3:0] hears = ((rx_mask & active) == 4'd0) ? 4'hF : rx_mask;
    return mask & active & hears;
  endfunction

  function automatic logic [3:0] random_mask(int planes);
    logic [3:0] mask = 4'd0;
    while ($countones(mask) < planes) mask[$urandom_range(Planes - 1)] = 1'b1;
    return mask;
  endfunction

  // One offer, held until taken
  task automatic offer(logic [3:0] mask);
    int waited = 0;
    int taken_before = ctl_taken.size();
    tag_now++;
    offers[tag_now] = '{mask: mask, allowed: allowed_planes(mask, peer_rx_mask, spr_plane_active),
                        rx_mask: peer_rx_mask, offered_at: cycle};
    if (offers[tag_now].allowed == 4'd0) fail($sformatf("offer %0d has no plane", tag_now));
    crd_ctl_plane_mask = mask;
    crd_ctl_refresh    = 1'($urandom_range(1));
    crd_ctl_payload    = {480'd0, 16'(tag_now)};
    crd_ctl_valid      = 1'b1;
    while (ctl_taken.size() == taken_before && waited < TakeLimit) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= TakeLimit)
      fail($sformatf("offer %0d on planes %b not taken in %0d cycles", tag_now, mask, TakeLimit));
    crd_ctl_valid      = 1'b0;
    crd_ctl_plane_mask = 4'd0;
    cycles($urandom_range(6, 1));
  endtask

  // A run of offers against one receive mask of the peer, each offer with
  // one or two planes that leave at least one the cell may take
  task automatic run_offers(logic [3:0] rx_mask, int count);
    peer_rx_mask = rx_mask;
    cycles(40);
    for (int n = 0; n < count; n++) begin
      logic [3:0] mask;
      do mask = random_mask($urandom_range(2, 1));
      while (allowed_planes(mask, rx_mask, spr_plane_active) == 4'd0);
      offer(mask);
    end
  endtask

  // Every control cell on the wire is one that was taken, in order, with
  // consecutive control sequence numbers, on a plane the offer allowed
  task automatic check_cells();
    logic [11:0] seq_next = '0;
    int          used     [4] = '{0, 0, 0, 0};
    foreach (wire_cells[i]) begin
      automatic int tag = int'(wire_cells[i].word[15:0]);
      if (wire_cells[i].dest != Peer)
        fail($sformatf("control cell %0d for endpoint %0d", i, wire_cells[i].dest));
      if (i > 0 && wire_cells[i].seq != seq_next)
        fail($sformatf("control cell %0d with sequence %0d, expected %0d", i, wire_cells[i].seq,
                       seq_next));
      seq_next = wire_cells[i].seq + 1'b1;
      if (i < ctl_taken.size() && tag != ctl_taken[i])
        fail($sformatf("control cell %0d taken with tag %0d, sent with tag %0d", i, ctl_taken[i],
                       tag));
      if (!offers.exists(tag)) begin
        fail($sformatf("control cell %0d on plane %0d with tag %0d never offered", i,
                       wire_cells[i].plane, tag));
        continue;
      end
      used[wire_cells[i].plane]++;
      if (!offers[tag].allowed[wire_cells[i].plane])
        fail($sformatf(
             "control cell of offer %0d (planes %b, peer hears %b) left on plane %0d at cycle %0d",
             tag,
             offers[tag].mask,
             offers[tag].rx_mask,
             wire_cells[i].plane,
             wire_cells[i].start
             ));
    end
    $display("%0d offers, %0d taken, %0d on the wire (planes 0 to 3: %0d %0d %0d %0d)", tag_now,
             ctl_taken.size(), wire_cells.size(), used[0], used[1], used[2], used[3]);
    $display("%0d free slots of active planes outside the offer passed over", free_skipped);
    if (ctl_taken.size() != tag_now)
      fail($sformatf("%0d offers but %0d taken", tag_now, ctl_taken.size()));
    if (wire_cells.size() != ctl_taken.size())
      fail($sformatf("%0d control cells taken but %0d sent", ctl_taken.size(), wire_cells.size()));
    foreach (used[p]) if (used[p] == 0) fail($sformatf("no control cell on plane %0d", p));
    if (free_skipped < tag_now / 4) fail("too few free slots outside the offers were passed over");
  endtask

  initial begin
    rst_n              = 1'b0;
    crd_ctl_valid      = 1'b0;
    crd_ctl_plane_mask = 4'd0;
    crd_ctl_refresh    = 1'b0;
    crd_ctl_payload    = '0;
    peer_rx_mask       = 4'hF;
    cycles(5);
    rst_n = 1'b1;

    // all four planes up
    for (int waited = 0; spr_plane_active != 4'hF && waited < 20000; waited++) cycles(1);
    if (spr_plane_active != 4'hF) begin
      fail($sformatf("active planes %b after bring-up", spr_plane_active));
      finish_test();
    end
    cycles(100);

    // peer hears every plane, then two, one and none of ours
    run_offers(4'hF, 120);
    run_offers(4'b0011, 30);
    run_offers(4'b0110, 30);
    run_offers(4'b1000, 20);
    run_offers(4'b0000, 40);
    cycles(200);

    if (spr_plane_active != 4'hF) fail($sformatf("active planes %b at the end", spr_plane_active));
    check_cells();
    finish_test();
  end

endmodule
