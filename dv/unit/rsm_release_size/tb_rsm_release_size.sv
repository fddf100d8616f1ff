// rsf_rsm credit reassembly: the 32-cell packet limit, length and gap drops, and where a discard ends
module tb_rsm_release_size;

  localparam int CELLS = 512;
  localparam int MAX_CELLS = 32;
  localparam int GAP_BIT = 0;
  localparam int NO_SOP_BIT = 1;
  localparam int LENGTH_BIT = 2;
  localparam int TOO_LONG_BIT = 3;
  localparam int RESYNC_BIT = 5;
  localparam int REASONS = 7;

  typedef enum int {
    KIND_GOOD,
    KIND_TOO_LONG,
    KIND_EARLY_EOP,
    KIND_LATE_EOP,
    KIND_GAP,
    KIND_NO_SOP,
    KIND_FLUSH,
    KIND_IDLE_FLUSH
  } kind_e;

  typedef struct {
    logic [127:0] data;
    logic [15:0]  keep;
    logic         last;
  } beat_t;

  // one descriptor still to be released, its address taken when it goes out
  typedef struct {
    bit       sop;
    bit       eop;
    bit [5:0] size;
    bit       gap;
    bit       flush;
    bit       deliver;
  } item_t;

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
  `include "unit_end.svh"

  `include "rsm_memory.svh"

  // release stream and expected output
  item_t        plan            [   64] [$];
  int           active_wins     [    $];
  desc_t        desc_queue      [    $];
  beat_t        expect_beats    [   64] [$];
  bit   [  2:0] window_epoch    [   64];
  int           expect_drops    [REASONS];
  int           seen_drops      [REASONS];
  string        names           [REASONS] = '{
      "GAP", "NO_SOP", "LENGTH", "TOO_LONG", "UNCORR", "RESYNC", "SCHED_BP"
  };
  int           expect_packets = 0;
  int           packets_out = 0;
  int           delivered = 0;
  int           full_packets = 0;
  int           open_stream = -1;
  int           ready_percent = 100;
  bit           generating = 1;
  bit           rel_taken = 0;

  function automatic int last_beat_of(bit eop, bit [5:0] size);
    int bytes = (eop && size != 0) ? size : 64;
    return (bytes - 1) / 16;
  endfunction

  function automatic beat_t make_beat(bit [511:0] data, int index, bit eop, bit [5:0] size);
    beat_t beat;
    int bytes = (eop && size != 0) ? size : 64;
    int left = bytes - 16 * index;
    beat.data = data[index*128+:128];
    beat.last = eop && index == last_beat_of(eop, size);
    beat.keep = (beat.last && left < 16) ? 16'((1 << left) - 1) : 16'hFFFF;
    return beat;
  endfunction

  function automatic bit [511:0] random_cell();
    bit [511:0] data;
    for (int word = 0; word < 16; word++) data[word*32+:32] = $urandom;
    return data;
  endfunction

  function automatic item_t data_item(bit sop, bit eop, bit [5:0] size, bit deliver);
    item_t item = '{default: 0};
    item.sop = sop;
    item.eop = eop;
    item.size = size;
    item.deliver = deliver;
    return item;
  endfunction

  function automatic item_t marker(bit flush);
    item_t item = '{default: 0};
    item.gap = !flush;
    item.flush = flush;
    return item;
  endfunction

  // cells first to last of a packet whose SOP claims length cells and whose EOP is cell count
  task automatic plan_cells(int win, bit has_sop, int length, int first, int last, int count,
                            bit deliver);
    for (int index = first; index <= last; index++) begin
      bit sop = has_sop && index == 1;
      bit eop = index == count;
      bit [5:0] size = 6'd0;
      if (sop && !eop) size = 6'(length);
      else if (eop) size = 6'($urandom_range(0, 63));
      plan[win].push_back(data_item(sop, eop, size, deliver));
    end
  endtask

  // The next packet of a window, with the outcome the reassembly rules give it
  task automatic plan_packet(int win);
    int pick = $urandom_range(99);
    int length;
    int count;
    int cut;
    kind_e kind;
    if (pick < 40) kind = KIND_GOOD;
    else if (pick < 52) kind = KIND_TOO_LONG;
    else if (pick < 62) kind = KIND_EARLY_EOP;
    else if (pick < 70) kind = KIND_LATE_EOP;
    else if (pick < 80) kind = KIND_GAP;
    else if (pick < 90) kind = KIND_NO_SOP;
    else if (pick < 96) kind = KIND_FLUSH;
    else kind = KIND_IDLE_FLUSH;
    case (kind)
      KIND_GOOD: begin
        pick = $urandom_range(99);
        count = pick < 25 ? MAX_CELLS : (pick < 40 ? 1 : $urandom_range(2, MAX_CELLS - 1));
        plan_cells(win, 1, count, 1, count, count, 1);
        expect_packets++;
        if (count == MAX_CELLS) full_packets++;
      end
      KIND_TOO_LONG: begin
        length = $urandom_range(99) < 50 ? MAX_CELLS + 1 : $urandom_range(MAX_CELLS + 2, 63);
        plan_cells(win, 1, length, 1, length, length, 0);
        expect_drops[TOO_LONG_BIT]++;
      end
      KIND_EARLY_EOP: begin
        length = $urandom_range(3, MAX_CELLS);
        count = $urandom_range(2, length - 1);
        plan_cells(win, 1, length, 1, count, count, 0);
        expect_drops[LENGTH_BIT]++;
      end
      KIND_LATE_EOP: begin
        length = $urandom_range(2, MAX_CELLS - 4);
        count = $urandom_range(length + 1, length + 4);
        plan_cells(win, 1, length, 1, count, count, 0);
        expect_drops[LENGTH_BIT]++;
      end
      KIND_GAP: begin
        count = $urandom_range(2, MAX_CELLS);
        cut = $urandom_range(1, count - 1);
        plan_cells(win, 1, count, 1, cut, count, 0);
        plan[win].push_back(marker(0));
        plan_cells(win, 1, count, cut + 1, count, count, 0);
        expect_drops[GAP_BIT]++;
      end
      KIND_NO_SOP: begin
        count = $urandom_range(1, 3);
        plan_cells(win, 0, 0, 1, count, count, 0);
        expect_drops[NO_SOP_BIT]++;
      end
      KIND_FLUSH: begin
        count = $urandom_range(2, MAX_CELLS);
        cut = $urandom_range(1, count - 1);
        plan_cells(win, 1, count, 1, cut, count, 0);
        plan[win].push_back(marker(1));
        expect_drops[RESYNC_BIT]++;
      end
      default: plan[win].push_back(marker(1));
    endcase
  endtask

  // one descriptor from a randomly picked window, so windows interleave
  task automatic queue_descriptor();
    int slot;
    int win;
    item_t item;
    desc_t desc;
    while (generating && active_wins.size() < 4) begin
      win = $urandom_range(63);
      if (plan[win].size() == 0) begin
        plan_packet(win);
        if ($urandom_range(99) < 50) plan_packet(win);
        active_wins.push_back(win);
      end
    end
    if (active_wins.size() == 0) return;
    slot = $urandom_range(active_wins.size() - 1);
    win = active_wins[slot];
    item = plan[win][0];
    if (!(item.gap || item.flush) && free_addr.size() == 0) return;
    void'(plan[win].pop_front());
    if (plan[win].size() == 0) active_wins.delete(slot);
    desc = '{default: 0};
    desc.win = win;
    if (item.flush) window_epoch[win]++;
    desc.epoch = window_epoch[win];
    desc.gap = item.gap;
    desc.flush = item.flush;
    if (!(item.gap || item.flush)) begin
      int pick = $urandom_range(free_addr.size() - 1);
      desc.addr = free_addr[pick];
      free_addr.delete(pick);
      memory[desc.addr] = random_cell();
      in_use[desc.addr] = 1;
      owner_win[desc.addr] = win;
      owner_epoch[desc.addr] = window_epoch[win];
      desc.sop = item.sop;
      desc.eop = item.eop;
      desc.size = item.size;
      if (item.deliver)
        for (int beat = 0; beat <= last_beat_of(item.eop, item.size); beat++)
        expect_beats[win].push_back(make_beat(memory[desc.addr], beat, item.eop, item.size));
    end
    desc_queue.push_back(desc);
  endtask

  task automatic drive_descriptor();
    if (rel_taken) void'(desc_queue.pop_front());
    if (desc_queue.size() < 8) queue_descriptor();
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

  // every accepted beat against its window, one packet at a time
  task automatic check_output();
    int stream = {m_axis_tid, m_axis_tdest};
    beat_t want;
    if (!(m_axis_tvalid && m_axis_tready)) return;
    if (open_stream >= 0 && stream != open_stream)
      fail($sformatf("beat of window %0d inside a packet of window %0d", stream, open_stream));
    if (m_axis_tuser[2]) fail($sformatf("abort beat on window %0d", stream));
    if (expect_beats[stream].size() == 0) begin
      fail($sformatf("unexpected beat on window %0d", stream));
      return;
    end
    want = expect_beats[stream].pop_front();
    if (m_axis_tdata !== want.data || m_axis_tkeep !== want.keep || m_axis_tlast !== want.last)
      fail($sformatf(
           "window %0d beat data %h keep %h last %b, expected %h %h %b",
           stream,
           m_axis_tdata[31:0],
           m_axis_tkeep,
           m_axis_tlast,
           want.data[31:0],
           want.keep,
           want.last
           ));
    delivered++;
    open_stream = m_axis_tlast ? -1 : stream;
  endtask

  task automatic one_cycle();
    @(negedge clk);
    cycle++;
    cal_time = cal_time + 1;
    sm_tv_req = (cycle % 1009 == 0);

    m_axis_tready = $urandom_range(99) < ready_percent;
    drive_descriptor();
    drive_memory();
    #1;

    check_output();
    check_free();
    for (int reason = 0; reason < REASONS; reason++) if (rsm_drop_evt[reason]) seen_drops[reason]++;
    if (rsm_pkt_out_evt) packets_out++;
    if (rsm_chk !== 7'b0) fail($sformatf("checker flags %b", rsm_chk));

    rel_taken = rob_rel_valid && rsm_rel_ready;
    read_pending = rsm_rd_valid && rob_rd_ready;
    read_addr = rsm_rd_addr;
  endtask

  task automatic run(int cycles);
    repeat (cycles) one_cycle();
  endtask

  initial begin
    reset_inputs(48'h0000_1234_0000);
    for (int addr = 0; addr < CELLS; addr++) free_addr.push_back(addr);
    for (int win = 0; win < 64; win++) window_epoch[win] = 3'(win);
    repeat (3) @(posedge clk);
    rst_n = 1;

    // host always ready, then with backpressure
    run(60000);
    ready_percent = 70;
    run(60000);

    // drain
    generating = 0;
    while (active_wins.size() > 0 || desc_queue.size() > 0) one_cycle();
    ready_percent = 100;
    run(3000);

    for (int addr = 0; addr < CELLS; addr++)
      if (in_use[addr]) fail($sformatf("address %0d never freed", addr));
    for (int win = 0; win < 64; win++)
      if (expect_beats[win].size() != 0)
        fail($sformatf("window %0d still expects %0d beats", win, expect_beats[win].size()));
    for (int reason = 0; reason < REASONS; reason++) begin
      $display("RSM_%s drops %0d, expected %0d", names[reason], seen_drops[reason],
               expect_drops[reason]);
      if (seen_drops[reason] != expect_drops[reason])
        fail($sformatf("%0d RSM_%s drops, expected %0d", seen_drops[reason], names[reason],
                       expect_drops[reason]));
    end
    $display("packets %0d counted out of %0d, %0d of them %0d cells long, %0d beats",
             packets_out, expect_packets, full_packets, MAX_CELLS, delivered);
    if (packets_out != expect_packets)
      fail($sformatf("%0d packets counted out, expected %0d", packets_out, expect_packets));
    if (full_packets < 100 || expect_drops[TOO_LONG_BIT] < 100 || expect_drops[LENGTH_BIT] < 100)
      fail("too few packets at or past the size limit");

    end_test(errors);
  end

  initial watchdog(400000);

endmodule
