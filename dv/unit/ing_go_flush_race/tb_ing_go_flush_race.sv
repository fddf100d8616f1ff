// rsf_ing with the source pipeline of rsf_crd answering its gos, racing a go against the first flush step of its head
module tb_ing_go_flush_race;

  localparam int GNT_W = 17;
  localparam int REQ_W = 41;
  localparam int FLUSH = 7;
  localparam int LIMIT = 1000;
  localparam int POP_GAP = 4;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  // rsf_ing ports
  logic         rst_n;
  logic [127:0] s_axis_tdata;
  logic [ 15:0] s_axis_tkeep;
  logic         s_axis_tlast;
  logic [  3:0] s_axis_tdest;
  logic [  1:0] s_axis_tuser;
  logic         s_axis_tvalid;
  logic         s_axis_tready;
  logic         csr_enable;
  logic [  4:0] csr_ep_count;
  logic [ 15:0] crd_peer_lost;
  logic         crd_upd_ready;
  logic [ 63:0] crd_voq_flush_wait;
  logic         spr_pop_valid;
  logic [  5:0] spr_pop_voq;
  logic [  1:0] spr_pop_tag;
  logic         spr_go_valid;
  logic [  5:0] spr_go_voq;
  logic         crd_go_done;
  logic         crd_go_ok;
  logic [ 11:0] crd_go_seq;
  logic [  5:0] crd_go_len;
  logic         ing_voq_upd_valid;
  logic [  5:0] ing_voq_upd_voq;
  logic [ 11:0] ing_voq_upd_cells;
  logic [  5:0] ing_voq_upd_head_len;
  logic         ing_voq_upd_head_sched;
  logic         ing_voq_upd_head_new;
  logic [  5:0] ing_voq_upd_next_len;
  logic         ing_voq_upd_flush_sop;
  logic [ 63:0] ing_voq_nonempty;
  logic [ 63:0] ing_voq_sched;
  logic         ing_cell_valid;
  logic [  1:0] ing_cell_tag;
  logic [511:0] ing_cell_data;
  logic         ing_cell_sop;
  logic         ing_cell_eop;
  logic [  5:0] ing_cell_size;
  logic         ing_cell_uncorr;
  logic [  7:0] ing_drop_evt;
  logic         ing_pkt_in_evt;
  logic         ing_ecc_corr_evt;
  logic [  6:0] ing_chk;

  // rsf_crd_src ports
  logic                 crd_run;
  logic                 crd_clear;
  logic [         63:0] crd_voq_elig;
  logic [         63:0] crd_voq_more;
  logic                 lane_valid;
  logic [          3:0] lane_peer;
  logic [4*GNT_W-1:0]   lane_bits;
  logic                 lane_done;
  logic [         15:0] unsync_mask;
  logic                 tx_rd_en;
  logic [          5:0] tx_rd_addr;
  logic [  REQ_W-1:0]   tx_rd_data;
  logic                 trigger_valid;
  logic [          3:0] trigger_peer;
  logic                 ing_overflow;
  logic                 src_parity_err;
  logic                 src_tvec_err;
  logic                 src_ecc1_err;
  logic                 src_ecc2_err;

  rsf_ing dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_axis_tdata          (s_axis_tdata),
      .s_axis_tkeep          (s_axis_tkeep),
      .s_axis_tlast          (s_axis_tlast),
      .s_axis_tdest          (s_axis_tdest),
      .s_axis_tuser          (s_axis_tuser),
      .s_axis_tvalid         (s_axis_tvalid),
      .s_axis_tready         (s_axis_tready),
      .csr_enable            (csr_enable),
      .csr_ep_id             (4'd0),
      .csr_ep_count          (csr_ep_count),
      .csr_peer_en           (16'hFFFF),
      .csr_class_mode        (8'h00),
      .csr_voq_cap           (12'd2047),
      .cal_locked            (1'b1),
      .crd_peer_lost         (crd_peer_lost),
      .crd_upd_ready         (crd_upd_ready),
      .crd_voq_flush_wait    (crd_voq_flush_wait),
      .spr_pop_valid         (spr_pop_valid),
      .spr_pop_voq           (spr_pop_voq),
      .spr_pop_tag           (spr_pop_tag),
      .spr_go_valid          (spr_go_valid),
      .spr_go_voq            (spr_go_voq),
      .crd_go_done           (crd_go_done),
      .crd_go_ok             (crd_go_ok),
      .ing_voq_upd_valid     (ing_voq_upd_valid),
      .ing_voq_upd_voq       (ing_voq_upd_voq),
      .ing_voq_upd_cells     (ing_voq_upd_cells),
      .ing_voq_upd_head_len  (ing_voq_upd_head_len),
      .ing_voq_upd_head_sched(ing_voq_upd_head_sched),
      .ing_voq_upd_head_new  (ing_voq_upd_head_new),
      .ing_voq_upd_next_len  (ing_voq_upd_next_len),
      .ing_voq_upd_flush_sop (ing_voq_upd_flush_sop),
      .ing_voq_nonempty      (ing_voq_nonempty),
      .ing_voq_sched         (ing_voq_sched),
      .ing_cell_valid        (ing_cell_valid),
      .ing_cell_tag          (ing_cell_tag),
      .ing_cell_data         (ing_cell_data),
      .ing_cell_sop          (ing_cell_sop),
      .ing_cell_eop          (ing_cell_eop),
      .ing_cell_size         (ing_cell_size),
      .ing_cell_uncorr       (ing_cell_uncorr),
      .ing_drop_evt          (ing_drop_evt),
      .ing_pkt_in_evt        (ing_pkt_in_evt),
      .ing_ecc_corr_evt      (ing_ecc_corr_evt),
      .ing_chk               (ing_chk),
      .sm_kill               (1'b0),
      .sm_latent             (1'b0),
      .sm_tv_req             (1'b0)
  );

  rsf_crd_src src (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .lat                   (1'b0),
      .tv_req                (1'b0),
      .run                   (crd_run),
      .clear                 (crd_clear),
      .csr_class_mode        (8'h00),
      .csr_ep_count          (csr_ep_count),
      .csr_peer_en           (16'hFFFF),
      .ing_voq_upd_valid     (ing_voq_upd_valid),
      .ing_voq_upd_voq       (ing_voq_upd_voq),
      .ing_voq_upd_cells     (ing_voq_upd_cells),
      .ing_voq_upd_head_len  (ing_voq_upd_head_len),
      .ing_voq_upd_head_sched(ing_voq_upd_head_sched),
      .ing_voq_upd_head_new  (ing_voq_upd_head_new),
      .ing_voq_upd_next_len  (ing_voq_upd_next_len),
      .ing_voq_upd_flush_sop (ing_voq_upd_flush_sop),
      .ing_voq_nonempty      (ing_voq_nonempty),
      .spr_go_valid          (spr_go_valid),
      .spr_go_voq            (spr_go_voq),
      .crd_go_done           (crd_go_done),
      .crd_go_ok             (crd_go_ok),
      .crd_go_seq            (crd_go_seq),
      .crd_go_len            (crd_go_len),
      .crd_voq_elig          (crd_voq_elig),
      .crd_voq_more          (crd_voq_more),
      .crd_voq_flush_wait    (crd_voq_flush_wait),
      .lane_valid            (lane_valid),
      .lane_peer             (lane_peer),
      .lane_bits             (lane_bits),
      .lane_done             (lane_done),
      .unsync_mask           (unsync_mask),
      .tx_rd_en              (tx_rd_en),
      .tx_rd_addr            (tx_rd_addr),
      .tx_rd_data            (tx_rd_data),
      .trigger_valid         (trigger_valid),
      .trigger_peer          (trigger_peer),
      .ing_overflow          (ing_overflow),
      .upd_ready             (crd_upd_ready),
      .parity_err            (src_parity_err),
      .tvec_err              (src_tvec_err),
      .ecc1_err              (src_ecc1_err),
      .ecc2_err              (src_ecc2_err)
  );

  // rsf_crd runs one cycle after ENABLE rises and clears its flows one cycle
  // after it falls
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) crd_run <= 1'b0;
    else crd_run <= csr_enable;
  end

  assign crd_clear = !crd_run;

  string  phase;
  string  test_name;
  int     errors = 0;
  longint cycle = 0;
  int     flushed = 0;
  int     packets_in = 0;
  bit     ret_sop[$];
  bit     ret_eop[$];

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string what);
    $display("%%Error: %s at cycle %0d", what, cycle);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      if (ing_drop_evt[FLUSH]) flushed++;
      if (ing_pkt_in_evt) packets_in++;
      if (ing_chk != '0) fail($sformatf("rsf_ing checker flags %b", ing_chk));
      if (src_parity_err || src_tvec_err || src_ecc1_err || src_ecc2_err || ing_overflow)
        fail("rsf_crd source pipeline error flag");
      if (ing_cell_valid) begin
        ret_sop.push_back(ing_cell_sop);
        ret_eop.push_back(ing_cell_eop);
      end
    end
  end

  // No flush step while the update of a first flush step is on its way
  always @(posedge clk) begin
    if (rst_n && dut.flush_go) begin
      if (crd_voq_flush_wait[dut.flush_voq])
        fail($sformatf("flush step of VOQ %0d while its flush wait is set", dut.flush_voq));
      if (ing_voq_upd_valid && ing_voq_upd_flush_sop && ing_voq_upd_voq == dut.flush_voq)
        fail($sformatf("flush step of VOQ %0d beside the update of its first flush step", dut.flush_voq));
    end
  end

  // Host port
  task automatic send_packet(int dest, int class_index, int bytes);
    int beats = (bytes + 15) / 16;
    int count = packets_in;
    for (int beat = 0; beat < beats; beat++) begin
      int left = bytes - beat * 16;
      @(negedge clk);
      s_axis_tvalid = 1;
      s_axis_tdest  = 4'(dest);
      s_axis_tuser  = 2'(class_index);
      s_axis_tlast  = beat == beats - 1;
      s_axis_tkeep  = left >= 16 ? 16'hFFFF : 16'((1 << left) - 1);
      s_axis_tdata  = {4{$urandom}};
      #1;
      while (!s_axis_tready) begin
        @(negedge clk);
        #1;
      end
    end
    @(negedge clk);
    s_axis_tvalid = 0;
    for (int i = 0; i < 500 && packets_in == count; i++) @(negedge clk);
    if (packets_in == count) fail($sformatf("packet to %0d class %0d not taken", dest, class_index));
  endtask

  // Control cell of a peer carrying a grant for all four of its flows
  task automatic grant(int peer, int epoch, int limit);
    @(negedge clk);
    lane_valid = 1;
    lane_peer  = 4'(peer);
    for (int k = 0; k < 4; k++) lane_bits[k*GNT_W+:GNT_W] = {1'b1, 1'b0, 3'(epoch), 12'(limit)};
    #1;
    while (!lane_done) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    lane_valid = 0;
    lane_bits  = '0;
    repeat (10) @(negedge clk);
  endtask

  // Request lane of a flow: {credit, sync, epoch, backlog, next, end}
  task automatic read_lane(int voq, output int epoch, output int next, output bit sync);
    @(negedge clk);
    tx_rd_en   = 1;
    tx_rd_addr = 6'(voq);
    @(negedge clk);
    tx_rd_en = 0;
    epoch = int'(tx_rd_data[38:36]);
    sync = tx_rd_data[39];
    next = int'(tx_rd_data[23:12]);
  endtask

  task automatic wait_elig(int voq);
    for (int i = 0; i < 300 && !crd_voq_elig[voq]; i++) @(negedge clk);
    if (!crd_voq_elig[voq]) fail($sformatf("VOQ %0d never eligible", voq));
  endtask

  // A go driven in the cycle after the current one and its answer
  task automatic ask_go(int voq, output bit ok, output int len);
    @(negedge clk);
    spr_go_valid = 1;
    spr_go_voq   = 6'(voq);
    @(negedge clk);
    spr_go_valid = 0;
    while (!crd_go_done) @(negedge clk);
    ok  = crd_go_ok;
    len = int'(crd_go_len);
  endtask

  // Pops the cells of a granted packet as rsf_spr does and checks that they
  // make one whole packet
  task automatic pop_packet(int voq, int len);
    ret_sop.delete();
    ret_eop.delete();
    for (int i = 0; i < len; i++) begin
      @(negedge clk);
      spr_pop_valid = 1;
      spr_pop_voq   = 6'(voq);
      spr_pop_tag   = 2'(i);
      @(negedge clk);
      spr_pop_valid = 0;
      repeat (POP_GAP) @(negedge clk);
    end
    repeat (10) @(negedge clk);
    if (ret_sop.size() != len) fail($sformatf("VOQ %0d: %0d cells back of %0d", voq, ret_sop.size(), len));
    foreach (ret_sop[i]) begin
      if (ret_sop[i] != (i == 0) || ret_eop[i] != (i == len - 1))
        fail($sformatf("VOQ %0d cell %0d of a %0d-cell go: sop %0b eop %0b", voq, i, len, ret_sop[i],
                       ret_eop[i]));
    end
  endtask

  // A new packet after the race must be charged exactly its length and leave
  // whole
  task automatic serve_new(int voq, int cells);
    int epoch, next_before, next_after, len;
    bit sync, ok;
    read_lane(voq, epoch, next_before, sync);
    send_packet(voq / 4, voq % 4, cells * 64);
    wait_elig(voq);
    ask_go(voq, ok, len);
    if (!ok || len != cells) fail($sformatf("VOQ %0d new packet: go ok %0b length %0d", voq, ok, len));
    else pop_packet(voq, len);
    read_lane(voq, epoch, next_after, sync);
    if (next_after != (next_before + cells) % 4096)
      fail($sformatf("VOQ %0d next_seq %0d after a %0d-cell packet, was %0d", voq, next_after, cells,
                     next_before));
  endtask

  // The step whose update rsf_crd has not seen yet
  task automatic wait_flush_step(int voq);
    for (int i = 0; i < 200 && !(dut.flush_go && dut.flush_voq == 6'(voq)); i++) @(negedge clk);
    if (!(dut.flush_go && dut.flush_voq == 6'(voq))) fail($sformatf("no flush step of VOQ %0d", voq));
  endtask

  // Peer 1 is lost with a 6-cell packet at the head of VOQ 7 (class 3), and
  // a go for VOQ 7 comes in the cycle after the first flush step, while the
  // flow is still synced in its old word.
  task automatic peer_loss();
    localparam int Peer = 1;
    localparam int Voq = 7;
    int epoch, next, len, base;
    bit sync, ok;
    grant(Peer, 0, LIMIT);
    send_packet(Peer, 3, 384);
    wait_elig(Voq);
    base = flushed;
    @(negedge clk);
    crd_peer_lost[Peer] = 1;
    unsync_mask[Peer] = 1;
    @(negedge clk);
    unsync_mask = '0;
    wait_flush_step(Voq);
    ask_go(Voq, ok, len);
    if (ok) begin
      fail($sformatf("go of %0d cells given to VOQ %0d after its flush began", len, Voq));
      pop_packet(Voq, len);
    end
    repeat (300) @(negedge clk);
    $display("peer loss: %0d cells flushed, go ok %0b", flushed - base, ok);
    if (flushed - base != 6) fail($sformatf("%0d cells flushed for the lost peer, expected 6", flushed - base));
    read_lane(Voq, epoch, next, sync);
    if (next != 0 || !sync)
      fail($sformatf("VOQ %0d flow after the loss: next_seq %0d sync %0b, expected 0 and unsynced", Voq, next, sync));
    crd_peer_lost[Peer] = 0;
    repeat (20) @(negedge clk);
    grant(Peer, epoch, LIMIT);
    serve_new(Voq, 2);
  endtask

  // The endpoint count drops below peer 2 and grows back one cycle after the
  // flush step of a single-cell head, with a 2-cell packet behind it.
  task automatic count_change();
    localparam int Peer = 2;
    localparam int Voq = 9;
    int epoch, next, len, base;
    bit sync, ok;
    grant(Peer, 0, LIMIT);
    send_packet(Peer, 1, 64);
    send_packet(Peer, 1, 128);
    wait_elig(Voq);
    base = flushed;
    @(negedge clk);
    csr_ep_count = 5'd2;
    wait_flush_step(Voq);
    @(negedge clk);
    csr_ep_count = 5'd4;
    spr_go_valid = 1;
    spr_go_voq   = 6'(Voq);
    @(negedge clk);
    spr_go_valid = 0;
    while (!crd_go_done) @(negedge clk);
    ok  = crd_go_ok;
    len = int'(crd_go_len);
    if (ok) begin
      fail($sformatf("go of %0d cells given to VOQ %0d after the flush of its head", len, Voq));
      pop_packet(Voq, len);
    end
    repeat (100) @(negedge clk);
    $display("endpoint count change: %0d cells flushed, go ok %0b", flushed - base, ok);
    if (flushed - base != 1) fail($sformatf("%0d cells flushed for the removed peer, expected 1", flushed - base));
    read_lane(Voq, epoch, next, sync);
    if (next != 0) fail($sformatf("VOQ %0d next_seq %0d before its next packet, expected 0", Voq, next));
    wait_elig(Voq);
    ask_go(Voq, ok, len);
    if (!ok || len != 2) fail($sformatf("VOQ %0d packet behind: go ok %0b length %0d", Voq, ok, len));
    else pop_packet(Voq, len);
    read_lane(Voq, epoch, next, sync);
    if (next != 2) fail($sformatf("VOQ %0d next_seq %0d after its 2-cell packet", Voq, next));
  endtask

  // ENABLE clears in the cycle whose go answer charges the packet behind the
  // busy head of VOQ 12. The rest of the head and the charged packet are
  // flushed whole.
  task automatic disable_charge();
    localparam int Peer = 3;
    localparam int Voq = 12;
    int epoch, next, len, base;
    bit sync, ok;
    grant(Peer, 0, LIMIT);
    send_packet(Peer, 0, 192);
    send_packet(Peer, 0, 128);
    wait_elig(Voq);
    ask_go(Voq, ok, len);
    if (!ok || len != 3) fail($sformatf("VOQ %0d head: go ok %0b length %0d", Voq, ok, len));
    @(negedge clk);
    spr_pop_valid = 1;
    spr_pop_voq   = 6'(Voq);
    @(negedge clk);
    spr_pop_valid = 0;
    repeat (40) @(negedge clk);
    base = flushed;

    // the answer lands in the first cycle with ENABLE low
    spr_go_valid = 1;
    spr_go_voq   = 6'(Voq);
    @(negedge clk);
    spr_go_valid = 0;
    repeat (3) @(negedge clk);
    csr_enable = 0;
    #1;
    if (!crd_go_done || !crd_go_ok) fail("no go answer for the packet behind as ENABLE clears");
    repeat (30) @(negedge clk);
    csr_enable = 1;
    repeat (100) @(negedge clk);
    $display("disable: %0d cells flushed", flushed - base);
    if (flushed - base != 4)
      fail($sformatf("%0d cells flushed at the disable, expected 2 of the head and 2 charged", flushed - base));
    if (ing_voq_nonempty[Voq]) fail($sformatf("VOQ %0d still holds cells after the disable", Voq));
    read_lane(Voq, epoch, next, sync);
    grant(Peer, epoch, seq_limit(next));
    serve_new(Voq, 1);
  endtask

  // ENABLE clears in the cycle of the first pop of the started head of VOQ
  // 14, while the last packet of the port waits to be appended to the same
  // VOQ. The pop holds the append off by one cycle, so the pop's write and
  // the append take the next two cycles of the queue pipeline. The rest of
  // the head is flushed, and the packet behind it stays and is sent after
  // the next enable.
  task automatic disable_pop_append();
    localparam int Peer = 3;
    localparam int Voq = 14;
    int epoch, next, len, base;
    bit sync, ok;
    grant(Peer, 0, LIMIT);
    send_packet(Peer, 2, 128);
    wait_elig(Voq);
    ask_go(Voq, ok, len);
    if (!ok || len != 2) fail($sformatf("VOQ %0d head: go ok %0b length %0d", Voq, ok, len));
    base = flushed;

    // four beats of a one-cell packet, appended two cycles after its last
    for (int beat = 0; beat < 4; beat++) begin
      @(negedge clk);
      s_axis_tvalid = 1;
      s_axis_tdest  = 4'(Peer);
      s_axis_tuser  = 2'd2;
      s_axis_tlast  = beat == 3;
      s_axis_tkeep  = 16'hFFFF;
      s_axis_tdata  = {4{$urandom}};
      #1;
      if (!s_axis_tready) fail("host port not ready for the packet behind the head");
    end
    @(negedge clk);
    s_axis_tvalid = 0;
    s_axis_tlast  = 0;
    @(negedge clk);
    csr_enable    = 0;
    spr_pop_valid = 1;
    spr_pop_voq   = 6'(Voq);
    spr_pop_tag   = 2'd0;
    #1;
    if (!(dut.ent_valid && dut.ent_last && dut.ent_voq == 6'(Voq)))
      fail("the packet behind the head is not waiting for its append at the pop");
    @(negedge clk);
    spr_pop_valid = 0;

    // the fourth cycle with ENABLE low
    repeat (2) @(negedge clk);
    #1;
    if (dut.u_voq.busy != '0) fail($sformatf("heads still started after a disable: %h", dut.u_voq.busy));
    repeat (30) @(negedge clk);
    csr_enable = 1;
    repeat (100) @(negedge clk);
    $display("disable at a pop: %0d cells flushed", flushed - base);
    if (flushed - base != 1)
      fail($sformatf("%0d cells flushed at the disable, expected the head's one unsent cell", flushed - base));
    if (!ing_voq_nonempty[Voq]) fail($sformatf("VOQ %0d lost the packet behind its head", Voq));

    read_lane(Voq, epoch, next, sync);
    grant(Peer, epoch, seq_limit(next));
    wait_elig(Voq);
    ask_go(Voq, ok, len);
    if (!ok || len != 1) fail($sformatf("VOQ %0d packet behind: go ok %0b length %0d", Voq, ok, len));
    else pop_packet(Voq, len);
  endtask

  function automatic int seq_limit(int next);
    return (next + LIMIT) % 4096;
  endfunction

  initial begin
    rst_n = 0;
    s_axis_tdata = '0;
    s_axis_tkeep = '0;
    s_axis_tlast = 0;
    s_axis_tdest = '0;
    s_axis_tuser = '0;
    s_axis_tvalid = 0;
    csr_enable = 1;
    csr_ep_count = 5'd4;
    crd_peer_lost = '0;
    spr_pop_valid = 0;
    spr_pop_voq = '0;
    spr_pop_tag = '0;
    spr_go_valid = 0;
    spr_go_voq = '0;
    lane_valid = 0;
    lane_peer = '0;
    lane_bits = '0;
    unsync_mask = '0;
    tx_rd_en = 0;
    tx_rd_addr = '0;
    repeat (5) @(negedge clk);
    rst_n = 1;
    repeat (2100) @(negedge clk);

    // +phase= runs one case alone, and a test of its own picks its case
    if (!$value$plusargs("phase=%s", phase)) phase = "all";
    if ($value$plusargs("test=%s", test_name) && test_name == "ing_disable_pop_append")
      phase = "pop_append";
    if (phase == "all" || phase == "loss") peer_loss();
    if (phase == "all" || phase == "count") count_change();
    if (phase == "all" || phase == "disable") disable_charge();
    if (phase == "pop_append") disable_pop_append();

    repeat (50) @(negedge clk);
    if (ing_voq_nonempty != '0) fail("VOQs not empty at the end");
    if (crd_voq_flush_wait != '0) fail($sformatf("flush waits left: %h", crd_voq_flush_wait));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #(10 * 40000);
    $fatal(1, "watchdog timeout");
  end

endmodule
