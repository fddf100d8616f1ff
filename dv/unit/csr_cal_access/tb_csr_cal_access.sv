// rsf_csr with rsf_cal behind it: calendar accesses beside the look-ahead reads and across a swap
module tb_csr_cal_access;

  localparam int SLOTS = 1024;
  localparam int PLANE_OFFSET = 4;
  localparam int LOOK_AHEAD = 2;
  localparam int CAL_WAIT_MAX = 32;
  localparam int ENTRY = 1 * SLOTS + 700;
  localparam int ENTRY_PLANE = ENTRY / SLOTS;
  localparam int ENTRY_SLOT = ENTRY % SLOTS;
  localparam int MAX_WRITES = 64;

  `include "csr_cal_dut.svh"

  bit     [ 6:0] bank_data     [2][4 * SLOTS];
  bit            checking = 0;
  bit            entry_apart = 0;
  int            entry_checks = 0;
  logic   [31:0] entry_history [LOOK_AHEAD];
  int            history_valid = 0;
  logic   [ 7:0] entry_seen;
  longint        entry_seen_cycle = -1;
  int            accesses = 0;
  int            wait_min = 1000;
  int            wait_max = 0;

  // The entry of a plane's slot is on cal_entry from two cycles before the
  // slot starts until the start, from the bank active at the start.
  always @(negedge clk) begin
    #2;
    if (rst_n && checking) begin
      for (int plane = 0; plane < 4; plane++)
        if (cal_phase == PLANE_OFFSET * plane && history_valid >= LOOK_AHEAD) begin
          automatic int index = plane * SLOTS + int'(cal_slot);
          automatic bit [6:0] data = bank_data[cal_bank][index];
          automatic bit [7:0] want = {^data, data};
          if (entry_apart && index == ENTRY) begin
            entry_seen = cal_entry[8*plane+:8];
            entry_seen_cycle = cycle;
          end else begin
            entry_checks++;
            for (int back = 0; back <= LOOK_AHEAD; back++) begin
              automatic logic [7:0] seen = back == 0 ? cal_entry[8*plane+:8] :
                  entry_history[back-1][8*plane+:8];
              if (seen !== want)
                fail($sformatf("plane %0d slot %0d bank %0d entry %h %0d cycles before the slot, expected %h",
                               plane, cal_slot, cal_bank, seen, back, want));
            end
          end
        end
      entry_history[1] = entry_history[0];
      entry_history[0] = cal_entry;
      if (history_valid < LOOK_AHEAD) history_valid++;
    end
  end

  function automatic logic [15:0] entry_addr(int index);
    return 16'h4000 + 16'(4 * index);
  endfunction

  task automatic timed(string what);
    accesses++;
    if (read_error) fail($sformatf("%s refused", what));
    if (wait_cycles > CAL_WAIT_MAX) fail($sformatf("%s took %0d cycles", what, wait_cycles));
    if (wait_cycles < wait_min) wait_min = wait_cycles;
    if (wait_cycles > wait_max) wait_max = wait_cycles;
  endtask

  // a shadow write far from any swap, and a read of it
  task automatic shadow_write(int index, bit [6:0] data);
    transfer(1'b1, entry_addr(index), {24'hFFFF_FF, 1'b1, data});
    timed($sformatf("write of entry %0d", index));
    bank_data[!cal_bank][index] = data;
  endtask

  task automatic shadow_read(int index);
    bit [6:0] data = bank_data[!cal_bank][index];
    transfer(1'b0, entry_addr(index), '0);
    timed($sformatf("read of entry %0d", index));
    if (read_data !== {24'h0, ^data, data})
      fail($sformatf("entry %0d reads %h, expected %h", index, read_data, {24'h0, ^data, data}));
  endtask

  // random writes and reads of the shadow bank for the given number of cycles
  task automatic hammer(longint cycles);
    int written[$];
    longint stop = cycle + cycles;
    while (cycle < stop) begin
      automatic int index = $urandom_range(4 * SLOTS - 1);
      if (index == ENTRY) continue;
      shadow_write(index, 7'($urandom));
      written.push_back(index);
      if (written.size() > 8) shadow_read(written[$urandom_range(written.size() - 1)]);
    end
  endtask

  // A swap taken from whichever bank is shadow when it comes
  task automatic swap();
    longint previous = last_swap;
    transfer(1'b1, 16'h094, 32'h1);
    while (last_swap == previous) @(negedge clk);
  endtask

  initial begin
    bit [6:0] values[$];
    bit [6:0] old_active;
    bit [6:0] old_shadow;
    bit [6:0] shadow_seen;
    longint boundary;
    bit found;

    start_up();
    checking = 1;

    // APB traffic beside the look-ahead reads, then the same with the written bank active
    hammer(SF_CYCLES);
    swap();
    hammer(SF_CYCLES + 2000);
    $display("[%0d] %0d calendar accesses, %0d to %0d wait cycles, %0d entries checked", cycle, accesses,
             wait_min, wait_max, entry_checks);
    if (entry_checks < 4 * SLOTS) fail("look-ahead entries not checked over a whole superframe");

    // Writes to one entry through an armed swap each land in the bank that is
    // shadow when they are performed, so the old shadow keeps a prefix of them.
    shadow_write(ENTRY, 7'h11);
    old_shadow = 7'h11;
    old_active = bank_data[cal_bank][ENTRY];
    entry_apart = 1;
    boundary = last_boundary;
    while (boundary < cycle + 400) boundary += SF_CYCLES;
    transfer(1'b1, 16'h094, 32'h1);
    while (cycle < boundary - 60) @(negedge clk);
    while (cycle < boundary + 60 && values.size() < MAX_WRITES) begin
      automatic bit [6:0] data = 7'h40 + 7'(values.size());
      transfer(1'b1, entry_addr(ENTRY), {25'h0, data});
      timed("write across the swap");
      values.push_back(data);
    end
    if (last_swap < boundary || last_swap > boundary + 8)
      fail($sformatf("armed swap taken in cycle %0d, boundary %0d", last_swap, boundary));
    while (entry_seen_cycle < boundary) @(negedge clk);
    transfer(1'b0, entry_addr(ENTRY), '0);
    timed("read after the swap");
    shadow_seen = read_data[6:0];
    if (read_data[7] !== ^read_data[6:0] || entry_seen[7] !== ^entry_seen[6:0])
      fail($sformatf("parity of the entry: look-ahead %h, APB %h", entry_seen, read_data));
    found = 0;
    for (int split = 0; split <= values.size(); split++) begin
      automatic bit [6:0] active_want = split == 0 ? old_shadow : values[split-1];
      automatic bit [6:0] shadow_want = split == values.size() ? old_active : values[values.size()-1];
      if (entry_seen[6:0] == active_want && shadow_seen == shadow_want) found = 1;
    end
    if (!found)
      fail($sformatf("after %0d writes across the swap the active entry holds %h and the shadow %h", values.size(),
                     entry_seen[6:0], shadow_seen));
    $display("writes across the swap: %0d, active entry %h, shadow entry %h", values.size(), entry_seen[6:0],
             shadow_seen);
    bank_data[cal_bank][ENTRY] = entry_seen[6:0];
    bank_data[!cal_bank][ENTRY] = shadow_seen;
    entry_apart = 0;
    hammer(SF_CYCLES);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #(10 * 12 * SF_CYCLES);
    $fatal(1, "watchdog timeout");
  end

endmodule
