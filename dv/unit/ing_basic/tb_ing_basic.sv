// rsf_ing credit packets of 64 to 2,048 bytes to three peers and four classes, mixed with
// runts, giants and packets to invalid destinations, popped packet by packet after a go
module tb_ing_basic;

  localparam int VOQS = 64;
  localparam int PACKETS = 400;
  localparam int POP_LAT = 3;
  localparam int UPD_LAT = 2;
  localparam int DROP_REASONS = 8;
  localparam int RUNT = 0;
  localparam int GIANT = 1;
  localparam int DEST = 3;

  typedef struct {
    int         voq;
    int         bytes;
    bit [511:0] cells[$];
  } packet_t;

  typedef struct {
    longint     due;
    bit [1:0]   tag;
    bit [511:0] data;
    bit         sop;
    bit         eop;
    bit [5:0]   size;
  } cell_t;

  `include "ing_dut.svh"
  `include "ing_host.svh"

  // Negedge count, the time base of the driver and the checkers
  longint  tick = 0;

  // Reference queues. A packet is accepted at its last beat, becomes visible
  // with its append update and leaves with the update of its last pop.
  packet_t accepted          [        VOQS] [$];
  packet_t visible           [        VOQS] [$];
  int      popped            [        VOQS];
  longint  pop_tick          [        VOQS];
  bit      pop_eop           [        VOQS];
  bit      in_service        [        VOQS];
  cell_t   expect_cells      [           $];

  int      drops_expected    [DROP_REASONS];
  int      drops_seen        [DROP_REASONS];
  int      good_expected = 0;
  int      good_seen = 0;
  int      updates_seen = 0;
  int      cells_seen = 0;
  bit      host_done = 0;

  always @(negedge clk) tick <= tick + 1;

  // Cell size field as the cell header defines it
  function automatic bit [5:0] cell_size(int bytes, int index);
    int cells = (bytes + 63) / 64;
    if (index == cells - 1) return 6'(bytes % 64);
    if (index == 0) return 6'(cells);
    return 6'd0;
  endfunction

  function automatic int visible_cells(int voq);
    int sum = 0;
    foreach (visible[voq][i]) begin
      if (i != 0 || popped[voq] == 0) sum += visible[voq][i].cells.size();
    end
    return sum;
  endfunction

  function automatic int head_length(int voq);
    return visible[voq].size() != 0 ? visible[voq][0].cells.size() : 0;
  endfunction

  // Host port
  task automatic send_and_expect(int dest, int class_index, int bytes);
    packet_t packet;
    bit [7:0] payload[];
    int beats = (bytes + 15) / 16;
    bit dest_ok = dest != 0 && dest < 4;
    payload = new[bytes];
    foreach (payload[i]) payload[i] = 8'($urandom);
    packet.voq   = dest * 4 + class_index;
    packet.bytes = bytes;
    for (int chunk = 0; chunk < (bytes + 63) / 64; chunk++) begin
      bit [511:0] data = '0;
      for (int offset = 0; offset < 64 && chunk * 64 + offset < bytes; offset++)
      data[offset*8+:8] = payload[chunk*64+offset];
      packet.cells.push_back(data);
    end
    for (int beat = 0; beat < beats; beat++) begin
      logic [127:0] word = '0;
      for (int offset = 0; offset < 16 && beat * 16 + offset < bytes; offset++)
      word[offset*8+:8] = payload[beat*16+offset];
      @(negedge clk);
      drive_beat(dest, class_index, bytes, beat, word);
      #1;
      while (!s_axis_tready) begin
        @(negedge clk);
        #1;
      end
    end
    @(negedge clk);
    s_axis_tvalid = 0;
    if (bytes < 64) drops_expected[RUNT]++;
    else if (bytes > 2048) drops_expected[GIANT]++;
    else if (!dest_ok) drops_expected[DEST]++;
    else begin
      accepted[packet.voq].push_back(packet);
      good_expected++;
    end
    repeat ($urandom_range(0, 3)) @(negedge clk);
  endtask

  initial begin
    reset_inputs();
    release_reset();
    for (int index = 0; index < PACKETS; index++) begin
      automatic int pick = $urandom_range(99);
      automatic int dest = $urandom_range(1, 3);
      automatic int bytes = $urandom_range(64, 2048);
      if (pick < 6) bytes = $urandom_range(1, 63);
      else if (pick < 10) bytes = $urandom_range(2049, 2200);
      else if (pick < 16) dest = ($urandom_range(1) != 0) ? 0 : $urandom_range(4, 15);
      else if (pick < 50) bytes = $urandom_range(64, 200);
      send_and_expect(dest, $urandom_range(3), bytes);
    end
    host_done = 1;
  end

  // Packet source side: a go for the head packet, then one pop every four or more cycles
  task automatic serve(int voq);
    packet_t packet = visible[voq][0];
    in_service[voq] = 1;
    give_go(voq);
    foreach (packet.cells[index]) begin
      cell_t entry;
      @(negedge clk);
      spr_pop_valid = 1;
      spr_pop_voq = 6'(voq);
      spr_pop_tag = 2'($urandom);
      entry.due = tick + POP_LAT;
      entry.tag = spr_pop_tag;
      entry.data = packet.cells[index];
      entry.sop = index == 0;
      entry.eop = index == packet.cells.size() - 1;
      entry.size = cell_size(packet.bytes, index);
      expect_cells.push_back(entry);
      pop_tick[voq] = tick;
      pop_eop[voq]  = entry.eop;
      @(negedge clk);
      spr_pop_valid = 0;
      repeat ($urandom_range(2, 4)) @(negedge clk);
    end
    in_service[voq] = 0;
  endtask

  initial begin
    automatic int start = $urandom_range(VOQS - 1);
    foreach (pop_tick[voq]) pop_tick[voq] = -100;
    wait (rst_n);
    forever begin
      automatic bit found = 0;
      @(negedge clk);
      for (int step = 0; step < VOQS && !found; step++) begin
        automatic int voq = (start + step) % VOQS;
        if (visible[voq].size() != 0 && popped[voq] == 0 && !in_service[voq]) begin
          found = 1;
          start = voq + 1;
          serve(voq);
        end
      end
    end
  end

  // Returned cells
  always @(negedge clk) begin
    if (expect_cells.size() != 0 && expect_cells[0].due == tick) begin
      automatic cell_t entry = expect_cells.pop_front();
      cells_seen++;
      if (!ing_cell_valid) fail("no cell three cycles after its pop");
      else if (ing_cell_tag != entry.tag || ing_cell_sop != entry.sop || ing_cell_eop != entry.eop
               || ing_cell_size != entry.size || ing_cell_uncorr)
        fail($sformatf(
             "cell tag %0d sop %0b eop %0b size %0d uncorr %0b, expected %0d %0b %0b %0d 0",
             ing_cell_tag,
             ing_cell_sop,
             ing_cell_eop,
             ing_cell_size,
             ing_cell_uncorr,
             entry.tag,
             entry.sop,
             entry.eop,
             entry.size
             ));
      else if (ing_cell_data != entry.data) fail("cell data differs");
    end else if (ing_cell_valid) fail("cell without a pop");
  end

  // VOQ updates against the reference. An update two cycles after a pop of
  // its VOQ is that pop's, any other one is an append of the next accepted packet.
  always @(negedge clk) begin
    if (rst_n && ing_voq_upd_valid) begin
      automatic int voq = int'(ing_voq_upd_voq);
      bit head_new;
      updates_seen++;
      if (pop_tick[voq] == tick - UPD_LAT) begin
        head_new = 0;
        if (pop_eop[voq]) begin
          void'(visible[voq].pop_front());
          popped[voq] = 0;
          head_new = visible[voq].size() != 0;
        end else begin
          popped[voq]++;
        end
      end else if (accepted[voq].size() == 0) begin
        fail($sformatf("update of VOQ %0d with no packet accepted or popped", voq));
        head_new = 0;
      end else begin
        head_new = visible[voq].size() == 0;
        visible[voq].push_back(accepted[voq].pop_front());
      end
      if (int'(ing_voq_upd_cells) != visible_cells(
              voq
          ) || int'(ing_voq_upd_head_len) != head_length(
              voq
          ) || ing_voq_upd_head_new != head_new || ing_voq_upd_head_sched)
        fail($sformatf(
             "VOQ %0d update cells %0d len %0d new %0b sched %0b, expected %0d %0d %0b 0",
             voq,
             ing_voq_upd_cells,
             ing_voq_upd_head_len,
             ing_voq_upd_head_new,
             ing_voq_upd_head_sched,
             visible_cells(
                 voq
             ),
             head_length(
                 voq
             ),
             head_new
             ));
      if (ing_voq_nonempty[voq] != (head_length(voq) != 0))
        fail($sformatf("VOQ %0d nonempty flag %0b", voq, ing_voq_nonempty[voq]));
    end
  end

  // Events and checkers
  always @(negedge clk) begin
    if (rst_n) begin
      for (int reason = 0; reason < DROP_REASONS; reason++)
      if (ing_drop_evt[reason]) drops_seen[reason]++;
      if (ing_pkt_in_evt) good_seen++;
      if (ing_chk != '0) fail($sformatf("checker flags %b", ing_chk));
      if (ing_voq_sched != '0) fail("scheduled flag on a credit-only run");
    end
  end

  initial begin
    bit drained;
    wait (host_done);
    for (int wait_cycles = 0; wait_cycles < 400000; wait_cycles++) begin
      @(negedge clk);
      drained = expect_cells.size() == 0;
      foreach (accepted[voq]) drained &= accepted[voq].size() == 0 && visible[voq].size() == 0;
      if (drained) break;
    end
    repeat (50) @(negedge clk);
    if (!drained) fail("packets left in the reference queues");
    if (ing_voq_nonempty != '0) fail("VOQs not empty at the end");
    if (good_seen != good_expected)
      fail($sformatf("%0d packets counted in, expected %0d", good_seen, good_expected));
    for (int reason = 0; reason < DROP_REASONS; reason++)
    if (drops_seen[reason] != drops_expected[reason])
      fail($sformatf(
           "drop reason %0d counted %0d, expected %0d",
           reason,
           drops_seen[reason],
           drops_expected[reason]
           ));
    $display("%0d good packets, %0d cells, %0d updates, drops runt %0d giant %0d dest %0d",
             good_seen, cells_seen, updates_seen, drops_seen[RUNT], drops_seen[GIANT],
             drops_seen[DEST]);
    if (errors == 0 && good_seen > PACKETS / 2) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
