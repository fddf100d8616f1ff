// rsf_rsm egress with scheduled cells cutting into packets, host backpressure, gaps and timeouts
module tb_rsm_sched;

  localparam int BP_BIT = 6;
  localparam int GAP_BIT = 0;
  localparam int UNCORR_BIT = 4;
  localparam int LEAD = 2;
  localparam int CELLS = 512;

  typedef enum int {
    MODE_IDLE,
    MODE_OPEN,
    MODE_DISCARD
  } mode_e;

  typedef enum int {
    OUT_DISCARD,
    OUT_DELIVER,
    OUT_ABORT
  } outcome_e;

  typedef struct {
    logic [127:0] data;
    logic [15:0]  keep;
    logic         last;
    logic         abort;
  } beat_t;

  typedef struct {
    int         stream;
    bit [11:0]  seq;
    bit         sop;
    bit         eop;
    bit [5:0]   size;
    bit [511:0] data;
    bit         uncorr;
    longint     due;
    outcome_e   outcome;
    mode_e      mode_before;
  } sched_t;

  typedef struct {
    int       win;
    int       addr;
    bit       sop;
    bit       eop;
    bit [5:0] size;
    bit [2:0] epoch;
    bit       gap;
    bit       flush;
  } desc_t;

  `include "rsm_dut.svh"

  `include "rsm_memory.svh"

  // credit traffic
  desc_t          desc_queue            [    $];
  beat_t          expect_beats          [   64] [$];
  int             credit_packets = 0;
  int             credit_beats = 0;
  bit     [  2:0] window_epoch          [   64];
  int             ready_percent = 100;
  int             broken_percent = 0;
  bit             credit_on = 1;

  // scheduled traffic
  sched_t         pending               [    $];
  mode_e          stream_mode           [   64];
  bit             stream_owed           [   64];
  bit             stream_known          [   64];
  bit     [ 11:0] stream_expect         [   64];
  longint         stream_open_at        [   64];
  bit     [ 11:0] send_seq              [   64];
  int             send_left             [   64];
  bit             sending = 0;
  int             gap_percent = 0;
  int             uncorr_percent = 0;
  int             uncorr_events = 0;
  int             sched_delivered = 0;
  int             sched_bp_expected = 0;
  int             sched_aborts = 0;
  int             timeouts_seen = 0;
  int             active_stream = -1;
  longint         first_at = -1;
  int             first_stream;
  beat_t          first_beat;
  int             active_left = 0;
  bit             held_now = 0;
  bit             rel_taken = 0;
  bit             was_valid = 0;
  bit             was_taken = 0;

  function automatic beat_t make_beat(bit [511:0] data, int index, bit eop, bit [5:0] size,
                                      int last_index);
    beat_t beat;
    int bytes = (eop && size != 0) ? size : 64;
    int left = bytes - 16 * index;
    beat.data  = data[index*128+:128];
    beat.last  = eop && index == last_index;
    beat.keep  = (beat.last && left < 16) ? 16'((1 << left) - 1) : 16'hFFFF;
    beat.abort = 0;
    return beat;
  endfunction

  function automatic int last_beat_of(bit eop, bit [5:0] size);
    int bytes = (eop && size != 0) ? size : 64;
    return (bytes - 1) / 16;
  endfunction

  function automatic beat_t null_beat();
    beat_t beat;
    beat.data  = '0;
    beat.keep  = '0;
    beat.last  = 1;
    beat.abort = 1;
    return beat;
  endfunction

  function automatic bit [511:0] random_cell();
    bit [511:0] data;
    for (int word = 0; word < 16; word++) data[word*32+:32] = $urandom;
    return data;
  endfunction

  // credit packets on windows of sources 0 to 7
  // A broken packet has a gap marker or a flush after its first cells, so
  // it is dropped and only freed. A flush also moves the window's epoch.
  task automatic queue_packet();
    int win = $urandom_range(31);
    int cells = $urandom_range(1, 5);
    bit [5:0] last_size = 6'($urandom_range(1, 64));
    int broken = (cells > 1 && $urandom_range(99) < broken_percent) ? $urandom_range(1, 2) : 0;
    int cut = cells > 1 ? $urandom_range(1, cells - 1) : cells;
    if (free_addr.size() < cells || !credit_on) return;
    for (int index = 0; index < cells; index++) begin
      desc_t desc;
      int pick;
      int addr;
      bit eop = index == cells - 1;
      if (broken != 0 && index == cut) begin
        desc = '{default: 0};
        desc.win = win;
        desc.gap = broken == 1;
        desc.flush = broken == 2;
        if (desc.flush) window_epoch[win]++;
        desc.epoch = window_epoch[win];
        desc_queue.push_back(desc);
        if (desc.flush) return;
      end
      pick = $urandom_range(free_addr.size() - 1);
      addr = free_addr[pick];
      free_addr.delete(pick);
      memory[addr] = random_cell();
      in_use[addr] = 1;
      owner_win[addr] = win;
      owner_epoch[addr] = window_epoch[win];
      desc = '{default: 0};
      desc.win = win;
      desc.addr = addr;
      desc.sop = index == 0;
      desc.eop = eop;
      desc.size = desc.sop && !eop ? 6'(cells) : (eop ? last_size : 6'd0);
      desc.epoch = window_epoch[win];
      desc_queue.push_back(desc);
      if (broken == 0)
        for (int beat = 0; beat <= last_beat_of(eop, last_size); beat++)
        expect_beats[win].push_back(
            make_beat(memory[addr], beat, eop, last_size, last_beat_of(eop, last_size)));
    end
  endtask

  task automatic drive_descriptor();
    if (rel_taken) void'(desc_queue.pop_front());
    if (desc_queue.size() < 8) queue_packet();
    rob_rel_valid = desc_queue.size() > 0;
    if (rob_rel_valid) begin
      rob_rel_win   = 6'(desc_queue[0].win);
      rob_rel_addr  = 9'(desc_queue[0].addr);
      rob_rel_sop   = desc_queue[0].sop;
      rob_rel_eop   = desc_queue[0].eop;
      rob_rel_size  = desc_queue[0].size;
      rob_rel_epoch = desc_queue[0].epoch;
      rob_rel_null  = desc_queue[0].gap;
      rob_rel_flush = desc_queue[0].flush;
    end
  endtask

  // scheduled cells on the four plane grids, sources 8 to 15
  task automatic plan_sched();
    int stream;
    sched_t item;
    if (!sending || (cycle % 18) % 4 != 0 || (cycle % 18) > 12 || $urandom_range(99) >= 70) return;
    stream = 32 + $urandom_range(31);
    if (send_left[stream] == 0) send_left[stream] = $urandom_range(1, 4);
    item.stream = stream;
    item.seq = send_seq[stream];
    item.sop = next_is_sop[stream];
    item.eop = send_left[stream] == 1;
    item.size = item.eop ? 6'($urandom_range(0, 63)) : 6'd0;
    item.data = random_cell();
    item.uncorr = $urandom_range(99) < uncorr_percent;
    item.due = cycle + LEAD + 2;
    next_is_sop[stream] = item.eop;
    send_seq[stream]++;
    send_left[stream]--;
    // a cell lost in the fabric leaves a gap in the stream
    if ($urandom_range(99) >= gap_percent) pending.push_back(item);
  endtask

  bit next_is_sop[64];

  task automatic present_sched();
    rob_sched_valid = 0;
    if (pending.size() == 0 || pending[0].due != cycle + LEAD) return;
    rob_sched_valid = 1;
    rob_sched_src = 4'(pending[0].stream >> 2);
    rob_sched_class = 2'(pending[0].stream & 3);
    rob_sched_seq = pending[0].seq;
    rob_sched_sop = pending[0].sop;
    rob_sched_eop = pending[0].eop;
    rob_sched_size = pending[0].size;
    rob_sched_uncorr = pending[0].uncorr;
    rob_sched_data = pending[0].data;
  endtask

  // expected handling of a cell, decided with the stream state before it
  task automatic decide(ref sched_t item);
    int stream = item.stream;
    bit gap = stream_known[stream] && item.seq != stream_expect[stream];
    mode_e mode = stream_mode[stream];
    item.mode_before = mode;
    if (stream_owed[stream]) item.outcome = OUT_ABORT;
    else if (item.uncorr) item.outcome = mode == MODE_OPEN ? OUT_ABORT : OUT_DISCARD;
    else if (mode == MODE_OPEN && (gap || item.sop)) item.outcome = OUT_ABORT;
    else if (mode == MODE_OPEN || item.sop) item.outcome = OUT_DELIVER;
    else item.outcome = OUT_DISCARD;
    stream_known[stream]  = 1;
    stream_expect[stream] = item.seq + 1;
  endtask

  // at T - 1, the first beat can go out only if the host holds nothing and
  // the previous scheduled cell has shown its last beat
  task automatic settle(ref sched_t item);
    int stream = item.stream;
    bit can_go = !held_now && active_left == 0;
    bit wants = item.outcome != OUT_DISCARD;
    bit owed_before = stream_owed[stream];
    if (rsm_drop_evt[UNCORR_BIT] !== (item.uncorr && !owed_before &&
                                      (item.mode_before == MODE_OPEN || item.sop)))
      fail($sformatf(
           "stream %0d seq %0d: uncorrectable drop %b", stream, item.seq, rsm_drop_evt[UNCORR_BIT]
           ));
    if (rsm_drop_evt[UNCORR_BIT]) uncorr_events++;
    if (rsm_drop_evt[BP_BIT] !== (wants && !can_go))
      fail($sformatf(
           "stream %0d seq %0d: backpressure drop %b, expected %b",
           stream,
           item.seq,
           rsm_drop_evt[BP_BIT],
           wants && !can_go
           ));
    if (wants && !can_go) begin
      sched_bp_expected++;
      if (item.outcome == OUT_ABORT || item.mode_before == MODE_OPEN) begin
        if (!owed_before) expect_beats[stream].push_back(null_beat());
        stream_owed[stream] = 1;
      end
      stream_mode[stream] = item.eop ? MODE_IDLE : MODE_DISCARD;
      return;
    end
    case (item.outcome)
      OUT_DELIVER: begin
        int last = last_beat_of(item.eop, item.size);
        for (int beat = 0; beat <= last; beat++)
        expect_beats[stream].push_back(make_beat(item.data, beat, item.eop, item.size, last));
        if (item.mode_before != MODE_OPEN) stream_open_at[stream] = cycle - 1;
        stream_mode[stream] = item.eop ? MODE_IDLE : MODE_OPEN;
        active_stream = stream;
        active_left = last + 1;
        first_at = cycle + 1;
        first_stream = stream;
        first_beat = make_beat(item.data, 0, item.eop, item.size, last);
        sched_delivered++;
      end
      OUT_ABORT: begin
        if (!owed_before) expect_beats[stream].push_back(null_beat());
        stream_mode[stream] = item.eop ? MODE_IDLE : MODE_DISCARD;
        first_at = cycle + 1;
        first_stream = stream;
        first_beat = null_beat();
        sched_aborts++;
      end
      default: stream_mode[stream] = item.eop ? MODE_IDLE : MODE_DISCARD;
    endcase
  endtask

  // a beat first shown this cycle, for owed aborts, timeouts and the active cell
  task automatic watch_output();
    int stream = {m_axis_tid, m_axis_tdest};
    bit fresh = m_axis_tvalid && (!was_valid || was_taken);
    if (cycle == first_at && !(fresh && stream == first_stream && m_axis_tdata === first_beat.data
                               && m_axis_tuser[2] === first_beat.abort))
      fail($sformatf("first beat of a stream %0d cell missing at its cycle", first_stream));
    if (!fresh) return;
    if (m_axis_tuser[1:0] != m_axis_tdest) fail("tuser class differs from tdest");
    if (stream == active_stream && active_left > 0) active_left--;
    if (stream < 32 || !m_axis_tuser[2]) return;
    if (stream_owed[stream]) begin
      stream_owed[stream] = 0;
    end else
    if (expect_beats[stream].size() > 0 && expect_beats[stream][0].abort) begin
    end else if (stream_mode[stream] == MODE_OPEN &&
                 cycle - stream_open_at[stream] > csr_sched_timeout) begin
      // a scan closes a stream open too long
      stream_mode[stream] = MODE_DISCARD;
      expect_beats[stream].push_back(null_beat());
      timeouts_seen++;
    end else begin
      fail($sformatf("abort on stream %0d that owes none", stream));
    end
  endtask

  // every accepted beat against its stream
  task automatic check_output();
    int stream = {m_axis_tid, m_axis_tdest};
    beat_t want;
    if (!(m_axis_tvalid && m_axis_tready)) return;
    if (expect_beats[stream].size() == 0) begin
      fail($sformatf("unexpected beat on stream %0d abort %b", stream, m_axis_tuser[2]));
      return;
    end
    want = expect_beats[stream].pop_front();
    if (m_axis_tdata !== want.data || m_axis_tkeep !== want.keep || m_axis_tlast !== want.last
        || m_axis_tuser[2] !== want.abort)
      fail($sformatf(
           "stream %0d beat data %h keep %h last %b abort %b, expected %h %h %b %b",
           stream,
           m_axis_tdata[31:0],
           m_axis_tkeep,
           m_axis_tlast,
           m_axis_tuser[2],
           want.data[31:0],
           want.keep,
           want.last,
           want.abort
           ));
    if (stream < 32) begin
      credit_beats++;
      if (want.last) credit_packets++;
    end
  endtask

  sched_t staged[$];

  task automatic one_cycle();
    @(negedge clk);
    cycle++;
    cal_time = cal_time + 1;
    sm_tv_req = (cycle % 1009 == 0);

    // inputs of this cycle
    m_axis_tready = $urandom_range(99) < ready_percent;
    drive_descriptor();
    drive_memory();
    plan_sched();
    present_sched();
    #1;

    // outputs of this cycle
    held_now = m_axis_tvalid && !m_axis_tready;
    watch_output();
    check_output();
    check_free();
    if (rsm_chk !== 7'b0) fail($sformatf("checker flags %b", rsm_chk));

    // a cell staged last cycle settles now, at T - 1
    if (staged.size() > 0) begin
      sched_t item = staged.pop_front();
      settle(item);
    end else if (rsm_drop_evt[BP_BIT]) begin
      fail("backpressure drop without a cell");
    end
    if (rob_sched_valid) begin
      sched_t item = pending.pop_front();
      decide(item);
      staged.push_back(item);
    end

    // handshakes of this cycle
    rel_taken = rob_rel_valid && rsm_rel_ready;
    read_pending = rsm_rd_valid && rob_rd_ready;
    read_addr = rsm_rd_addr;
    was_valid = m_axis_tvalid;
    was_taken = m_axis_tvalid && m_axis_tready;
  endtask

  task automatic run(int cycles);
    repeat (cycles) one_cycle();
  endtask
  task automatic drain();
    sending = 0;
    credit_on = 0;
    ready_percent = 100;
    run(3000);
    for (int addr = 0; addr < CELLS; addr++)
      if (in_use[addr]) fail($sformatf("address %0d never freed", addr));
    for (int win = 0; win < 32; win++)
      if (expect_beats[win].size() != 0)
        fail($sformatf("window %0d still expects %0d beats", win, expect_beats[win].size()));
    for (int stream = 0; stream < 64; stream++) begin
      if (expect_beats[stream].size() != 0 && stream >= 32)
        fail($sformatf("stream %0d still expects %0d beats", stream, expect_beats[stream].size()));
    end
  endtask

  initial begin
    reset_inputs(48'h0000_1234_0000);
    for (int addr = 0; addr < CELLS; addr++) free_addr.push_back(addr);
    for (int stream = 0; stream < 64; stream++) begin
      next_is_sop[stream]  = 1;
      window_epoch[stream] = 3'(stream);
    end
    repeat (3) @(posedge clk);
    rst_n   = 1;

    // host always ready, scheduled cells cut into packets
    sending = 1;
    run(20000);
    $display("ready host        cycle %6d sched %0d aborts %0d bp %0d credit packets %0d", cycle,
             sched_delivered, sched_aborts, sched_bp_expected, credit_packets);
    if (sched_bp_expected != 0) fail("backpressure drop with the host always ready");

    // host backpressure
    ready_percent = 80;
    run(20000);
    $display("backpressure      cycle %6d sched %0d aborts %0d bp %0d credit packets %0d", cycle,
             sched_delivered, sched_aborts, sched_bp_expected, credit_packets);
    if (sched_bp_expected == 0) fail("no backpressure drop");

    // host holds m_axis for a long stretch, as while a drained window waits
    begin
      automatic int bp_before = sched_bp_expected;
      ready_percent = 0;
      run(4000);
      ready_percent = 100;
      run(2000);
      $display("long hold         cycle %6d sched %0d aborts %0d bp %0d credit packets %0d", cycle,
               sched_delivered, sched_aborts, sched_bp_expected, credit_packets);
      if (sched_bp_expected - bp_before < 100)
        fail($sformatf("only %0d backpressure drops in a hold of 4000 cycles",
                       sched_bp_expected - bp_before));
    end

    // sequence gaps
    ready_percent = 100;
    gap_percent   = 10;
    run(20000);
    $display("gaps              cycle %6d sched %0d aborts %0d bp %0d credit packets %0d", cycle,
             sched_delivered, sched_aborts, sched_bp_expected, credit_packets);
    if (sched_aborts == 0) fail("no abort after a gap");
    gap_percent = 0;  // uncorrectable scheduled cells and broken credit packets
    uncorr_percent = 5;
    broken_percent = 10;
    ready_percent = 90;
    run(20000);
    $display(
        "errors and drops  cycle %6d sched %0d aborts %0d uncorrectable %0d credit packets %0d",
        cycle, sched_delivered, sched_aborts, uncorr_events, credit_packets);
    if (uncorr_events == 0) fail("no uncorrectable scheduled cell");
    uncorr_percent = 0;
    broken_percent = 0;
    ready_percent = 100;

    // a stream left open times out
    csr_sched_timeout = 16'd500;
    sending = 0;
    run(2000);
    if (timeouts_seen == 0) fail("no timeout close");
    $display("timeout           cycle %6d timeouts %0d", cycle, timeouts_seen);
    csr_sched_timeout = 16'hFFFF;

    drain();
    if (sched_delivered < 2000)
      fail($sformatf("only %0d scheduled cells delivered", sched_delivered));
    if (credit_packets < 1000) fail($sformatf("only %0d credit packets", credit_packets));

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #(10 * 200000);
    $fatal(1, "watchdog timeout");
  end

endmodule
