// rsf_rsm credit packets of 1 to 32 cells with uncorrectable cells in the resequencing memory,
// and with +test=rsm_fail_silent_valid fail-silent kills under host backpressure
module tb_rsm_credit;

  localparam int UNCORR_BIT = 4;
  localparam int CELLS = 512;
  localparam int WINDOWS = 64;
  localparam int READ_LAT = 2;

  typedef struct {
    logic [127:0] data;
    logic [15:0]  keep;
    logic         last;
  } beat_t;

  typedef struct {
    int       win;
    int       addr;
    bit       sop;
    bit       eop;
    bit [5:0] size;
    bit [2:0] epoch;
  } desc_t;

  `include "rsm_dut.svh"
  `include "unit_end.svh"

  // resequencing memory, a bad word stays bad until it is written again
  bit     [511:0] memory              [   CELLS];
  bit             bad                 [   CELLS];
  bit             in_use              [   CELLS];
  int             owner_win           [   CELLS];
  bit     [  2:0] owner_epoch         [   CELLS];
  int             free_addr           [       $];
  bit             read_valid          [READ_LAT];
  int             read_addr           [READ_LAT];

  // traffic and expectations
  desc_t          desc_queue          [       $];
  beat_t          expect_beats        [ WINDOWS] [$];
  bit     [  2:0] window_epoch        [ WINDOWS];
  int             min_cells = 1;
  int             max_cells = 32;
  int             bad_percent = 0;
  int             ready_percent = 100;
  int             read_percent = 100;
  bit             traffic_on = 1;
  int             packets_sent = 0;
  int             packets_bad = 0;
  int             packets_seen = 0;
  int             uncorr_drops = 0;
  int             beats_seen = 0;
  bit             rel_taken = 0;

  function automatic beat_t make_beat(bit [511:0] data, int index, bit eop, bit [5:0] size);
    beat_t beat;
    int bytes = (eop && size != 0) ? size : 64;
    int left = bytes - 16 * index;
    beat.data = data[index*128+:128];
    beat.last = eop && index == (bytes - 1) / 16;
    beat.keep = (beat.last && left < 16) ? 16'((1 << left) - 1) : 16'hFFFF;
    return beat;
  endfunction

  function automatic bit [511:0] random_cell();
    bit [511:0] data;
    for (int word = 0; word < 16; word++) data[word*32+:32] = $urandom;
    return data;
  endfunction

  // A packet's descriptors follow each other, so each window's beats come in queue order
  task automatic queue_packet();
    int win = $urandom_range(WINDOWS - 1);
    int cells = $urandom_range(min_cells, max_cells);
    bit [5:0] last_size = 6'($urandom_range(1, 63));
    bit packet_bad = 0;
    int addrs[$];
    if (free_addr.size() < cells || !traffic_on) return;
    for (int index = 0; index < cells; index++) begin
      int pick = $urandom_range(free_addr.size() - 1);
      addrs.push_back(free_addr[pick]);
      free_addr.delete(pick);
    end
    // a bad cell anywhere in the packet, often past the first one
    if ($urandom_range(99) < bad_percent) begin
      int index = $urandom_range(cells - 1);
      if (cells > 2 && $urandom_range(1) == 1) index = $urandom_range(1, cells - 2);
      packet_bad = 1;
      bad[addrs[index]] = 1;
    end
    for (int index = 0; index < cells; index++) begin
      desc_t desc;
      int addr = addrs[index];
      bit eop = index == cells - 1;
      memory[addr] = random_cell();
      in_use[addr] = 1;
      owner_win[addr] = win;
      owner_epoch[addr] = window_epoch[win];
      desc.win = win;
      desc.addr = addr;
      desc.sop = index == 0;
      desc.eop = eop;
      desc.size = desc.sop && !eop ? 6'(cells) : (eop ? last_size : 6'd0);
      desc.epoch = window_epoch[win];
      desc_queue.push_back(desc);
      if (!packet_bad)
        for (int beat = 0; beat <= ((eop ? last_size : 64) - 1) / 16; beat++)
        expect_beats[win].push_back(make_beat(memory[addr], beat, eop, last_size));
    end
    packets_sent++;
    if (packet_bad) packets_bad++;
  endtask

  task automatic drive_descriptor();
    if (rel_taken) void'(desc_queue.pop_front());
    if (desc_queue.size() < 4) queue_packet();
    rob_rel_valid = desc_queue.size() > 0;
    if (rob_rel_valid) begin
      rob_rel_win   = 6'(desc_queue[0].win);
      rob_rel_addr  = 9'(desc_queue[0].addr);
      rob_rel_sop   = desc_queue[0].sop;
      rob_rel_eop   = desc_queue[0].eop;
      rob_rel_size  = desc_queue[0].size;
      rob_rel_epoch = desc_queue[0].epoch;
    end
  endtask

  // memory read port with the latency of rsf_rob
  task automatic drive_memory();
    rob_rd_valid  = read_valid[READ_LAT-1];
    rob_rd_data   = read_valid[READ_LAT-1] ? memory[read_addr[READ_LAT-1]] : '0;
    rob_rd_uncorr = read_valid[READ_LAT-1] && bad[read_addr[READ_LAT-1]];
    rob_rd_ready  = $urandom_range(99) < read_percent;
  endtask

  task automatic check_free();
    if (!rsm_free_valid) return;
    if (!in_use[rsm_free_addr]) begin
      fail($sformatf("free of address %0d that is not in use", rsm_free_addr));
      return;
    end
    if (rsm_free_win != owner_win[rsm_free_addr] || rsm_free_epoch != owner_epoch[rsm_free_addr])
      fail($sformatf(
           "free of %0d as window %0d epoch %0d, expected %0d epoch %0d",
           rsm_free_addr,
           rsm_free_win,
           rsm_free_epoch,
           owner_win[rsm_free_addr],
           owner_epoch[rsm_free_addr]
           ));
    in_use[rsm_free_addr] = 0;
    bad[rsm_free_addr] = 0;
    free_addr.push_back(rsm_free_addr);
  endtask

  task automatic check_output();
    int win = {m_axis_tid, m_axis_tdest};
    beat_t want;
    if (!(m_axis_tvalid && m_axis_tready)) return;
    beats_seen++;
    if (m_axis_tuser[2]) fail($sformatf("abort beat on window %0d", win));
    if (expect_beats[win].size() == 0) begin
      fail($sformatf("unexpected beat on window %0d", win));
      return;
    end
    want = expect_beats[win].pop_front();
    if (m_axis_tdata !== want.data || m_axis_tkeep !== want.keep || m_axis_tlast !== want.last)
      fail($sformatf(
           "window %0d beat data %h keep %h last %b, expected %h %h %b",
           win,
           m_axis_tdata[31:0],
           m_axis_tkeep,
           m_axis_tlast,
           want.data[31:0],
           want.keep,
           want.last
           ));
    if (m_axis_tlast) packets_seen++;
  endtask

  task automatic one_cycle();
    @(negedge clk);
    cycle++;
    m_axis_tready = $urandom_range(99) < ready_percent;
    drive_descriptor();
    drive_memory();
    #1;
    check_output();
    check_free();
    if (rsm_drop_evt[UNCORR_BIT]) uncorr_drops++;
    if ((rsm_drop_evt & ~(7'd1 << UNCORR_BIT)) !== 7'd0)
      fail($sformatf("drop events %b", rsm_drop_evt));
    if (rsm_chk !== 7'b0) fail($sformatf("checker flags %b", rsm_chk));
    rel_taken = rob_rel_valid && rsm_rel_ready;
    for (int stage = READ_LAT - 1; stage > 0; stage--) begin
      read_valid[stage] = read_valid[stage-1];
      read_addr[stage]  = read_addr[stage-1];
    end
    read_valid[0] = rsm_rd_valid && rob_rd_ready;
    read_addr[0]  = rsm_rd_addr;
  endtask

  task automatic run(int cycles);
    repeat (cycles) one_cycle();
  endtask

  task automatic drain();
    traffic_on = 0;
    ready_percent = 100;
    read_percent = 100;
    run(3000);
    for (int addr = 0; addr < CELLS; addr++)
      if (in_use[addr]) fail($sformatf("address %0d never freed", addr));
    for (int win = 0; win < WINDOWS; win++)
      if (expect_beats[win].size() != 0)
        fail($sformatf("window %0d still expects %0d beats", win, expect_beats[win].size()));
    if (uncorr_drops != packets_bad)
      fail($sformatf(
           "%0d uncorrectable drops counted for %0d bad packets", uncorr_drops, packets_bad));
    if (packets_seen != packets_sent - packets_bad)
      fail($sformatf(
           "%0d packets delivered of %0d clean ones", packets_seen, packets_sent - packets_bad));
    traffic_on = 1;
  endtask

  // Port use with back-to-back packets of one size, in beats per cycle
  task automatic measure(int cells);
    int beats_before;
    min_cells = cells;
    max_cells = cells;
    run(500);
    beats_before = beats_seen;
    run(10000);
    $display("%2d-cell packets    port use %0.3f beats per cycle", cells,
             real'(beats_seen - beats_before) / 10000.0);
  endtask

  // Reset the unit and the memory model between rounds
  task automatic restart();
    rst_n = 0;
    sm_kill = 0;
    rob_rel_valid = 0;
    rob_rd_valid = 0;
    rob_rd_uncorr = 0;
    repeat (3) @(posedge clk);
    free_addr.delete();
    desc_queue.delete();
    for (int addr = 0; addr < CELLS; addr++) begin
      free_addr.push_back(addr);
      in_use[addr] = 0;
      bad[addr] = 0;
    end
    for (int win = 0; win < WINDOWS; win++) expect_beats[win].delete();
    for (int stage = 0; stage < READ_LAT; stage++) read_valid[stage] = 0;
    rel_taken = 0;
    @(negedge clk);
    rst_n = 1;
  endtask

  task automatic shift_reads();
    for (int stage = READ_LAT - 1; stage > 0; stage--) begin
      read_valid[stage] = read_valid[stage-1];
      read_addr[stage]  = read_addr[stage-1];
    end
    read_valid[0] = rsm_rd_valid && rob_rd_ready;
    read_addr[0]  = rsm_rd_addr;
  endtask

  // The kill must take m_axis_tvalid low in its own cycle, whether or not
  // the host is ready, and keep it low while it lasts
  task automatic kill_round(int traffic_cycles, int ready);
    int waited = 0;
    ready_percent = ready;
    run(traffic_cycles);
    while (!m_axis_tvalid && waited < 1000) begin
      one_cycle();
      waited++;
    end
    if (!m_axis_tvalid) begin
      fail("no beat offered before the kill");
      return;
    end
    @(negedge clk);
    cycle++;
    sm_kill = 1;
    rob_rel_valid = 0;
    m_axis_tready = $urandom_range(99) < ready_percent;
    drive_memory();
    #1;
    if (m_axis_tvalid !== 1'b0)
      fail($sformatf("m_axis_tvalid high in the first cycle of the kill (tready %b)", m_axis_tready
           ));
    shift_reads();
    repeat (200) begin
      @(negedge clk);
      cycle++;
      m_axis_tready = $urandom_range(99) < ready_percent;
      drive_memory();
      #1;
      if (m_axis_tvalid !== 1'b0) fail("m_axis_tvalid high during the kill");
      shift_reads();
    end
  endtask

  task automatic kill_sequence();
    int rounds;
    int ready_levels[3];
    rounds = 0;
    ready_levels = '{100, 60, 20};
    // kills at random points of the stream, host ready 100, 60 and 20 percent of cycles
    foreach (ready_levels[index]) begin
      for (int round = 0; round < 10; round++) begin
        restart();
        kill_round($urandom_range(50, 2000), ready_levels[index]);
        rounds++;
      end
    end
    $display("%0d kills, %0d beats delivered before them", rounds, beats_seen);
    if (beats_seen < 1000) fail($sformatf("only %0d beats delivered", beats_seen));
  endtask

  task automatic credit_sequence();
    // clean packets, host and read port always ready
    run(20000);
    $display("clean             cycle %6d packets %0d", cycle, packets_seen);

    // bad cells in one packet of five, with host and read port backpressure
    bad_percent   = 20;
    ready_percent = 80;
    read_percent  = 70;
    run(40000);
    $display("bad cells         cycle %6d packets %0d bad %0d drops %0d", cycle, packets_seen,
             packets_bad, uncorr_drops);
    drain();
    if (packets_bad < 50) fail($sformatf("only %0d bad packets", packets_bad));

    // port use, no errors, host and read port always ready
    bad_percent = 0;
    measure(1);
    measure(4);
    measure(12);
    measure(32);
    drain();
    if (packets_seen < 1000) fail($sformatf("only %0d packets delivered", packets_seen));
  endtask

  initial begin
    reset_inputs(48'd0);
    for (int win = 0; win < WINDOWS; win++) window_epoch[win] = 3'(win);
    if ($test$plusargs("test=rsm_fail_silent_valid")) begin
      repeat (3) @(posedge clk);
      kill_sequence();
    end else begin
      for (int addr = 0; addr < CELLS; addr++) free_addr.push_back(addr);
      for (int stage = 0; stage < READ_LAT; stage++) read_valid[stage] = 0;
      repeat (3) @(posedge clk);
      rst_n = 1;
      credit_sequence();
    end

    end_test(errors);
  end

  initial watchdog(400000);

endmodule
