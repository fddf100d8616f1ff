// rsf_spr cells chosen for a slot whose link restarts before the load
module tb_spr_restart;

  `include "lib_tb_check.svh"

  localparam int SlotCycles = 18;
  localparam int CellBeats = 18;
  localparam int GoLat = 4;
  localparam int PopLat = 3;
  localparam int ModeHold = 4160;
  localparam int Trials = 36;
  localparam int TimeoutBase = 60;
  localparam int BringupPeriod = 30;
  localparam int DropSchedMiss = 4;
  localparam logic [1:0] KindCredit = 2'd0;
  localparam logic [1:0] KindSched = 2'd1;
  localparam logic [1:0] KindCtrl = 2'd2;
  localparam logic [1:0] KindKeepalive = 2'd3;
  localparam logic [3:0] EpId = 4'd0;
  localparam logic [3:0] Peer = 4'd1;
  localparam int Voq = 4;

  logic         clk;
  logic         rst_n;
  logic [127:0] pl_tx_data;
  logic [  3:0] pl_tx_valid;
  logic [  3:0] pl_tx_credit;
  logic [127:0] pl_rx_data;
  logic [  3:0] pl_rx_valid;
  logic [  3:0] pl_rx_credit;
  logic [ 15:0] csr_ka_period;
  logic [ 15:0] csr_ka_timeout;
  logic [ 47:0] cal_time;
  logic [  4:0] cal_phase;
  logic [  9:0] cal_slot;
  logic [ 31:0] cal_entry;
  logic [ 63:0] voq_nonempty;
  logic [ 63:0] voq_sched;
  logic         ing_cell_valid;
  logic [  1:0] ing_cell_tag;
  logic [511:0] ing_cell_data;
  logic         spr_pop_valid;
  logic [  5:0] spr_pop_voq;
  logic [  1:0] spr_pop_tag;
  logic         spr_go_valid;
  logic [  5:0] spr_go_voq;
  logic         crd_go_done;
  logic         crd_go_ok;
  logic [ 11:0] crd_go_seq;
  logic [ 63:0] crd_voq_elig;
  logic         crd_ctl_valid;
  logic [495:0] crd_ctl_payload;
  logic         spr_ctl_ready;
  logic [  3:0] spr_plane_up;
  logic [  4:0] spr_drop_evt;
  logic [  6:0] spr_chk;
  logic         upd_valid;
  logic         upd_echoed;
  logic [  3:0] upd_open;
  logic [  3:0] spr_tx_credit_wait;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [  3:0] spr_plane_rx_mask;
  logic [  3:0] spr_plane_active;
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
  logic [  3:0] spr_tx_cell_evt;
  logic [  3:0] spr_rx_cell_evt;
  logic         spr_tx_ctl_evt;
  logic         spr_rx_ctl_evt;
  /* verilator lint_on UNUSEDSIGNAL */

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Endpoint 0 of two, plane 0 looped back to itself and planes 1 to 3 unconnected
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
      .csr_plane_mask      (4'b0001),
      .csr_class_mode      (8'h00),
      .csr_ka_period       (csr_ka_period),
      .csr_ka_timeout      (csr_ka_timeout),
      .cal_time            (cal_time),
      .cal_phase           (cal_phase),
      .cal_slot            (cal_slot),
      .cal_realign         (1'b0),
      .cal_locked          (1'b1),
      .cal_entry           (cal_entry),
      .ing_voq_nonempty    (voq_nonempty),
      .ing_voq_sched       (voq_sched),
      .ing_cell_valid      (ing_cell_valid),
      .ing_cell_tag        (ing_cell_tag),
      .ing_cell_data       (ing_cell_data),
      .ing_cell_sop        (1'b1),
      .ing_cell_eop        (1'b1),
      .ing_cell_size       (6'd1),
      .ing_cell_uncorr     (1'b0),
      .spr_pop_valid       (spr_pop_valid),
      .spr_pop_voq         (spr_pop_voq),
      .spr_pop_tag         (spr_pop_tag),
      .spr_go_valid        (spr_go_valid),
      .spr_go_voq          (spr_go_voq),
      .crd_go_done         (crd_go_done),
      .crd_go_ok           (crd_go_ok),
      .crd_go_seq          (crd_go_seq),
      .crd_go_len          (6'd1),
      .crd_voq_elig        (crd_voq_elig),
      .crd_voq_more        (64'h0),
      .crd_quiet           (1'b0),
      .crd_peer_upd_valid  (upd_valid),
      .crd_peer_upd_peer   (Peer),
      .crd_peer_upd_rx_mask(4'hF),
      .crd_peer_upd_tx_mask(4'hF),
      .crd_peer_upd_echoed (upd_echoed),
      .crd_peer_upd_open   (upd_open),
      .crd_ctl_valid       (crd_ctl_valid),
      .crd_ctl_peer        (Peer),
      .crd_ctl_plane_mask  (4'b0001),
      .crd_ctl_refresh     (1'b0),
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

  // Plane 0 link. A cut link swallows our cells at the far end, which still
  // returns their credits, so our receiver hears nothing while the
  // transmitter keeps its credits until the silence restarts the link.
  logic       cut;
  logic [4:0] tx_beat_q;
  logic       swallow_q;
  logic       swallow_now;
  logic       tx_beat0;
  int         credits_owed;

  assign tx_beat0    = pl_tx_valid[0] && tx_beat_q == 5'd0;
  assign swallow_now = tx_beat0 ? cut : swallow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_beat_q    <= '0;
      swallow_q    <= 1'b0;
      pl_rx_valid  <= '0;
      pl_rx_data   <= '0;
      pl_tx_credit <= '0;
      credits_owed <= 0;
    end else begin
      automatic int owed = credits_owed + int'(pl_rx_credit[0]);
      if (!pl_tx_valid[0]) tx_beat_q <= '0;
      else tx_beat_q <= (tx_beat_q == 5'(CellBeats - 1)) ? 5'd0 : tx_beat_q + 1'b1;
      if (tx_beat0) swallow_q <= cut;
      pl_rx_valid[0]   <= pl_tx_valid[0] && !swallow_now;
      pl_rx_data[31:0] <= pl_tx_data[31:0];
      if (pl_tx_valid[0] && swallow_now && tx_beat_q == 5'(CellBeats - 1)) owed++;
      pl_tx_credit[0] <= owed != 0;
      credits_owed    <= (owed != 0) ? owed - 1 : 0;
    end
  end

  // Link credit wait against a credit count kept at the pins
  localparam int CreditWait = 64;
  int   model_credits[4];
  int   model_beat[4];
  int   no_credit[4];
  int   wait_errors = 0;
  logic [3:0] up_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_credits <= '{default: 0};
      model_beat    <= '{default: 0};
      no_credit     <= '{default: 0};
      up_q          <= '0;
    end else begin
      for (int p = 0; p < 4; p++) begin
        automatic int count = model_credits[p];
        if (pl_tx_valid[p] && model_beat[p] == 0 && count > 0) count--;
        if (pl_tx_credit[p] && count < 2) count++;
        if (up_q[p] && !spr_plane_up[p]) count = 0;
        model_credits[p] <= count;
        no_credit[p] <= (count != 0) ? 0 : no_credit[p] + 1;
        if (!pl_tx_valid[p] || model_beat[p] == CellBeats - 1) model_beat[p] <= 0;
        else model_beat[p] <= model_beat[p] + 1;

        // a few cycles either side of 64 are allowed for the registers between the pins and the count
        if (wait_errors < 4 && spr_tx_credit_wait[p] != (no_credit[p] >= CreditWait) &&
            (no_credit[p] < CreditWait - 4 || no_credit[p] > CreditWait + 4)) begin
          fail($sformatf("plane %0d credit wait %0b after %0d cycles without a link credit", p,
                         spr_tx_credit_wait[p], no_credit[p]));
          wait_errors <= wait_errors + 1;
        end
      end
      up_q <= spr_plane_up;
    end
  end

  // Cells on the wire of plane 0, logged at their first payload beat
  typedef struct {
    longint      start;
    logic [1:0]  kind;
    logic [3:0]  dest;
    logic [11:0] seq;
    logic [31:0] word;
  } cell_t;

  cell_t  wire_cells[$];
  cell_t  building;
  longint cycle = 0;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && pl_tx_valid[0]) begin
      if (tx_beat_q == 5'd0) begin
        building.start = cycle;
        building.dest  = pl_tx_data[31:28];
        building.kind  = pl_tx_data[21:20];
        building.seq   = pl_tx_data[19:8];
      end else if (tx_beat_q == 5'd2) begin
        building.word = pl_tx_data[31:0];
        wire_cells.push_back(building);
      end
    end
  end

  // Cells back from ing three cycles after each pop, tagged with a pop count
  logic [PopLat-1:0]      pop_pipe;
  logic [PopLat-1:0][1:0] tag_pipe;
  int                     pops = 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_pipe       <= '0;
      ing_cell_valid <= 1'b0;
      ing_cell_tag   <= '0;
      ing_cell_data  <= '0;
    end else begin
      pop_pipe       <= {pop_pipe[PopLat-2:0], spr_pop_valid};
      tag_pipe       <= {tag_pipe[PopLat-2:0], spr_pop_tag};
      ing_cell_valid <= pop_pipe[PopLat-2];
      ing_cell_tag   <= tag_pipe[PopLat-2];
      if (pop_pipe[PopLat-2]) begin
        ing_cell_data <= {480'd0, 32'(pops)};
        pops <= pops + 1;
      end
    end
  end

  // Control cells offered by crd, each with its own tag, held until taken
  int ctl_offered = 0;
  int ctl_taken[$];
  logic ctl_on = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crd_ctl_valid   <= 1'b0;
      crd_ctl_payload <= '0;
    end else if (spr_ctl_ready || !crd_ctl_valid) begin
      if (spr_ctl_ready) ctl_taken.push_back(int'(crd_ctl_payload[15:0]));
      crd_ctl_valid <= ctl_on;
      if (ctl_on) begin
        crd_ctl_payload <= {480'd0, 16'(ctl_offered + 1)};
        ctl_offered <= ctl_offered + 1;
      end
    end
  end

  // Go answers for one-cell credit packets, numbered from 100. Like crd,
  // the VOQ is no longer eligible from the cycle after the answer until its
  // cell has been popped.
  logic [GoLat-1:0] go_pipe;
  logic             go_on = 1'b0;
  logic             charged_q;
  logic [     11:0] go_next_seq;
  int               credit_pops = 0;

  assign crd_voq_elig = 64'(go_on && !charged_q) << Voq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_pipe     <= '0;
      charged_q   <= 1'b0;
      crd_go_done <= 1'b0;
      crd_go_ok   <= 1'b0;
      crd_go_seq  <= '0;
      go_next_seq <= 12'd100;
    end else begin
      go_pipe     <= {go_pipe[GoLat-2:0], spr_go_valid};
      crd_go_done <= go_pipe[GoLat-2];
      crd_go_ok   <= go_pipe[GoLat-2];
      if (go_pipe[GoLat-2]) begin
        crd_go_seq  <= go_next_seq;
        go_next_seq <= go_next_seq + 1'b1;
      end
      if (crd_go_done) charged_q <= 1'b1;
      else if (spr_pop_valid && !voq_sched[spr_pop_voq]) charged_q <= 1'b0;
      if (spr_pop_valid && !voq_sched[spr_pop_voq]) credit_pops <= credit_pops + 1;
    end
  end

  // Updates from the peer's control cells. Unless a test drives them, the
  // peer confirms our transmit mask in every cycle, so its credit cells may
  // take plane 0 as soon as the plane is active.
  logic       upd_auto = 1'b1;
  logic       upd_pulse = 1'b0;
  logic       upd_pulse_echoed = 1'b0;
  logic [3:0] upd_pulse_open = 4'h0;

  always_comb begin
    if (upd_auto) begin
      upd_valid  = 1'b1;
      upd_echoed = 1'b1;
      upd_open   = 4'hF;
    end else begin
      upd_valid  = upd_pulse;
      upd_echoed = upd_pulse_echoed;
      upd_open   = upd_pulse_open;
    end
  end

  // Counts of the load stage and the scheduled slots of plane 0
  int refused = 0;
  int credit_refused = 0;
  int kind_refused[4] = '{0, 0, 0, 0};
  int sched_slots = 0;
  int sched_misses = 0;
  logic sched_on = 1'b0;
  logic sched_on_slot = 1'b0;
  int ka_refused_at[$];

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (dut.ld_valid && dut.ld_plane == 2'd0 && !dut.load_any &&
          (dut.ld_kind != KindCredit || dut.data_refused) &&
          (dut.ld_kind != KindSched || dut.ld_returned)) begin
        refused <= refused + 1;
        if (dut.ld_kind == KindCredit) credit_refused <= credit_refused + 1;
        kind_refused[dut.ld_kind] <= kind_refused[dut.ld_kind] + 1;
        if (dut.ld_kind == KindKeepalive) ka_refused_at.push_back(int'(cycle));
      end
      if (cal_phase == 5'(SlotCycles - 3)) sched_on_slot <= sched_on;
      if (cal_phase == 5'd0 && sched_on_slot) sched_slots <= sched_slots + 1;
      if (spr_drop_evt[DropSchedMiss]) sched_misses <= sched_misses + 1;
      if (spr_chk != '0) fail($sformatf("checker flags %b", spr_chk));
    end
  end

  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_up(logic up);
    int waited = 0;
    while (spr_plane_up[0] != up && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    if (spr_plane_up[0] != up) fail($sformatf("plane 0 not %s", up ? "up" : "down"));
  endtask

  task automatic wait_phase(int phase);
    while (cal_phase != 5'(phase)) @(negedge clk);
  endtask

  // One trial: the link is cut, and its silence restarts it after the
  // timeout of the trial, which moves the restart across the slot grid.
  // The plane comes back with the bring-up keepalive period. With
  // stay_on_refusal set, the link stays cut once a credit cell has been
  // refused at its load.
  task automatic cut_link(int trial, int period, bit stay_on_refusal = 1'b0);
    csr_ka_timeout = 16'(TimeoutBase + trial);
    cut = 1'b1;
    wait_up(1'b0);
    cycles(10);
    if (stay_on_refusal && credit_refused != 0) return;
    cycles(30);
    csr_ka_period = BringupPeriod;
    cut = 1'b0;
    wait_up(1'b1);
    csr_ka_period = 16'(period);
    cycles(60);
  endtask

  task automatic peer_update(logic echoed, logic [3:0] open);
    upd_pulse        = 1'b1;
    upd_pulse_echoed = echoed;
    upd_pulse_open   = open;
    @(negedge clk);
    upd_pulse = 1'b0;
  endtask

  function automatic int credits_since(longint start);
    int count = 0;
    foreach (wire_cells[i])
    if (wire_cells[i].kind == KindCredit && wire_cells[i].start >= start) count++;
    return count;
  endfunction

  // Credit cells take plane 0 only once the peer has confirmed it in our
  // transmit mask, and after the plane has been down only once the peer
  // confirms it again. Every credit cell popped is still sent.
  task automatic run_open_plane();
    longint up_at;
    voq_nonempty[Voq] = 1'b1;
    go_on = 1'b1;
    cycles(1500);
    if (credits_since(0) != 0) fail("credit cell sent before the peer confirmed plane 0");
    peer_update(1'b0, 4'hF);
    cycles(500);
    if (credits_since(0) != 0) fail("credit cell sent after an update whose echo did not match");
    peer_update(1'b1, 4'b1110);
    cycles(500);
    if (credits_since(0) != 0) fail("credit cell sent on a plane the peer has not confirmed");
    peer_update(1'b1, 4'hF);
    cycles(1000);
    if (credits_since(0) == 0) fail("no credit cell after the peer confirmed plane 0");

    // plane 0 goes down and comes back
    cut = 1'b1;
    wait_up(1'b0);
    cycles(40);
    cut = 1'b0;
    wait_up(1'b1);
    up_at = cycle;
    cycles(1500);
    if (credits_since(up_at) != 0)
      fail("credit cell on plane 0 after its return, before a new confirmation");
    peer_update(1'b1, 4'hF);
    cycles(1000);
    if (credits_since(up_at) == 0) fail("no credit cell after the peer confirmed plane 0 again");

    go_on = 1'b0;
    cycles(300);
    $display("%0d credit cells popped, %0d sent, %0d after the plane came back", credit_pops,
             credits_since(0), credits_since(up_at));
    if (credits_since(0) != credit_pops)
      fail($sformatf("%0d credit cells popped but %0d sent", credit_pops, credits_since(0)));
  endtask

  // Every control cell that crd sees taken is on the wire once, in order,
  // with consecutive control sequence numbers
  task automatic run_ctrl();
    int ctl_cells[$];
    logic [11:0] seq_next = '0;
    csr_ka_period = 16'hFFFF;
    ctl_on = 1'b1;
    for (int trial = 0; trial < Trials; trial++) cut_link(trial, 16'hFFFF);
    ctl_on = 1'b0;
    cycles(200);
    foreach (wire_cells[i]) begin
      if (wire_cells[i].kind != KindCtrl) continue;
      ctl_cells.push_back(int'(wire_cells[i].word[15:0]));
      if (wire_cells[i].seq != seq_next)
        fail($sformatf(
             "control cell %0d with sequence %0d, expected %0d",
             ctl_cells.size(),
             wire_cells[i].seq,
             seq_next
             ));
      seq_next = wire_cells[i].seq + 1'b1;
    end
    $display("%0d control cells taken, %0d on the wire, %0d loads refused", ctl_taken.size(),
             ctl_cells.size(), refused);
    if (kind_refused[KindCtrl] == 0) fail("no control cell was refused at its load");
    if (ctl_cells.size() != ctl_taken.size())
      fail($sformatf("%0d control cells taken but %0d sent", ctl_taken.size(), ctl_cells.size()));
    foreach (ctl_taken[i]) begin
      if (i < ctl_cells.size() && ctl_cells[i] != ctl_taken[i]) begin
        fail($sformatf(
             "control cell %0d taken with tag %0d, sent with tag %0d", i, ctl_taken[i], ctl_cells[i]
             ));
        break;
      end
    end
  endtask

  // Every slot of plane 0 names the VOQ, whose head is always scheduled, so
  // each slot either starts its cell or counts TX_SCHED_MISS
  task automatic run_sched();
    int started = 0;
    cal_entry = 32'h0000_0041 | 32'(Peer);
    voq_sched[Voq] = 1'b1;
    voq_nonempty[Voq] = 1'b1;
    wait_phase(5);
    sched_on = 1'b1;
    for (int trial = 0; trial < Trials; trial++) cut_link(trial, BringupPeriod);
    wait_phase(5);
    sched_on  = 1'b0;
    cal_entry = '0;
    cycles(100);
    foreach (wire_cells[i]) if (wire_cells[i].kind == KindSched) started++;
    $display("%0d scheduled slots, %0d cells started, %0d counted as missed, %0d loads refused",
             sched_slots, started, sched_misses, refused);
    if (kind_refused[KindSched] == 0) fail("no scheduled cell was refused at its load");
    if (started + sched_misses != sched_slots)
      fail($sformatf(
           "%0d scheduled slots, but %0d cells started and %0d missed",
           sched_slots,
           started,
           sched_misses
           ));
  endtask

  // A keepalive refused at its load is still due, so it takes the next
  // slot of the plane, one slot before it would be due again after a send
  task automatic run_keepalive();
    longint last_count = -1;
    for (int trial = 0; trial < Trials; trial++) cut_link(trial, BringupPeriod);
    cycles(100);
    foreach (ka_refused_at[r]) begin
      bit found = 0;
      foreach (wire_cells[i]) begin
        if (wire_cells[i].kind != KindKeepalive || wire_cells[i].start < ka_refused_at[r]) continue;
        found = 1;
        if (wire_cells[i].start > ka_refused_at[r] + SlotCycles + 1)
          fail($sformatf(
               "keepalive refused at %0d went out %0d cycles later",
               ka_refused_at[r],
               wire_cells[i].start - ka_refused_at[r]
               ));
        break;
      end
      if (!found) fail($sformatf("no keepalive after the one refused at %0d", ka_refused_at[r]));
    end
    foreach (wire_cells[i]) begin
      if (wire_cells[i].kind != KindKeepalive) continue;
      if (last_count >= 0 && wire_cells[i].word[31:16] != 16'(last_count + 1))
        fail($sformatf("keepalive count %0d after %0d", wire_cells[i].word[31:16], last_count));
      last_count = wire_cells[i].word[31:16];
    end
    $display("%0d keepalives refused at the load", ka_refused_at.size());
    if (ka_refused_at.size() == 0) fail("no keepalive was refused at its load");
  endtask

  // A credit cell of the VOQ is refused at its load and kept, the VOQ's
  // next packet is scheduled, and the plane stays down past the hold. Every
  // credit cell popped must still be sent, and a cell of the VOQ whose kind
  // differs from the one before it must leave a full hold after it.
  task automatic run_mode_hold();
    int           credit_sent = 0;
    int           sched_sent = 0;
    longint       last_start = -1;
    logic   [1:0] last_kind = KindCredit;
    voq_nonempty[Voq] = 1'b1;
    go_on = 1'b1;
    for (int trial = 0; trial < Trials && credit_refused == 0; trial++)
      cut_link(trial, BringupPeriod, 1'b1);
    if (credit_refused == 0) begin
      fail("no credit cell was refused at its load");
      return;
    end
    go_on = 1'b0;
    voq_sched[Voq] = 1'b1;
    cal_entry = 32'h0000_0041 | 32'(Peer);
    cycles(ModeHold + 300);
    cut = 1'b0;
    wait_up(1'b1);
    cycles(ModeHold + 400);
    foreach (wire_cells[i]) begin
      if (wire_cells[i].kind == KindCredit) credit_sent++;
      else if (wire_cells[i].kind == KindSched) sched_sent++;
      else continue;
      if (last_start >= 0 && wire_cells[i].kind != last_kind &&
          wire_cells[i].start - last_start < ModeHold)
        fail($sformatf(
             "%s cell %0d cycles after the last %s cell, hold is %0d",
             wire_cells[i].kind == KindSched ? "scheduled" : "credit",
             wire_cells[i].start - last_start,
             last_kind == KindSched ? "scheduled" : "credit",
             ModeHold
             ));
      last_start = wire_cells[i].start;
      last_kind  = wire_cells[i].kind;
    end
    $display("%0d credit cells popped, %0d sent, %0d scheduled cells sent", credit_pops,
             credit_sent, sched_sent);
    if (credit_sent != credit_pops)
      fail($sformatf("%0d credit cells popped but %0d sent", credit_pops, credit_sent));
    if (sched_sent == 0) fail("no scheduled cell after the hold");
  endtask

  string test_name;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test=<name> given");
    rst_n          = 1'b0;
    upd_auto       = test_name != "spr_restart_open_plane";
    cut            = 1'b0;
    csr_ka_period  = BringupPeriod;
    csr_ka_timeout = 16'(TimeoutBase);
    cal_entry      = '0;
    voq_nonempty   = '0;
    voq_sched      = '0;
    cycles(5);
    rst_n = 1'b1;
    wait_up(1'b1);
    cycles(60);
    case (test_name)
      "spr_restart_ctrl": run_ctrl();
      "spr_restart_sched": run_sched();
      "spr_restart_keepalive": run_keepalive();
      "spr_restart_mode_hold": run_mode_hold();
      "spr_restart_open_plane": run_open_plane();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    if (refused == 0 && test_name != "spr_restart_open_plane") fail("no load was refused");
    finish_test();
  end

endmodule
