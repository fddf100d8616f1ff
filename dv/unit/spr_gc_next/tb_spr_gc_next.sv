// Unit test of rsf_spr_credit: one GC and one BE VOQ both eligible, GC packets back to back
module tb_spr_gc_next;

  `include "lib_tb_check.svh"

  localparam int GoLat = 4;
  localparam int GcVoq = 4;
  localparam int BeVoq = 6;
  localparam int Packets = 12;
  localparam int SlotCycles = 4;
  localparam int UpdateLat = 8;
  localparam int LookLat = 12;
  localparam int Timeout = 20000;

  `include "spr_credit_dut.svh"

  // Source side of rsf_crd and rsf_ing for the two VOQs, with credit for everything. A VOQ
  // is eligible for a fresh head, or, while its packet is sent, once ing has reported the
  // length of the packet behind it and that packet is not charged yet.
  int waiting     [2] [$];
  int charged     [2];
  bit fresh       [2];
  bit known       [2];
  int next_seq    [2];
  int sent        [2];
  int cycle;
  int known_due   [2] [$];
  int end_due     [2] [$];
  int ask_voq;
  int ask_due;
  int granted_voq [$];
  int granted_len [$];
  int cells_taken;
  int order       [$];
  int empty_slots;

  function automatic int side(int voq);
    return voq == GcVoq ? 0 : 1;
  endfunction

  function automatic bit chargeable(int k);
    if (charged[k] == 0) return waiting[k].size() != 0 && fresh[k];
    return charged[k] == 1 && known[k] && waiting[k].size() != 0;
  endfunction

  function automatic void show_hints();
    elig = '0;
    more = '0;
    nonempty = '0;
    for (int k = 0; k < 2; k++) begin
      int voq = k == 0 ? GcVoq : BeVoq;
      elig[voq] = chargeable(k);
      more[voq] = charged[k] != 0 && waiting[k].size() != 0;
      nonempty[voq] = charged[k] != 0 || waiting[k].size() != 0;
    end
  endfunction

  initial begin
    rst_n       = 1'b0;
    go_done     = 1'b0;
    go_ok       = 1'b0;
    go_seq      = '0;
    go_len      = '0;
    take_data   = 1'b0;
    ask_voq     = -1;
    cycle       = 0;
    cells_taken = 0;
    empty_slots = 0;

    // 513 to 2,048 bytes, 9 to 32 cells
    for (int k = 0; k < 2; k++) begin
      charged[k]  = 0;
      fresh[k]    = 1'b1;
      known[k]    = 1'b0;
      next_seq[k] = k * 1024;
      sent[k]     = 0;
      for (int n = 0; n < Packets; n++) waiting[k].push_back($urandom_range(32, 9));
    end
    show_hints();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    while ((sent[0] < Packets || sent[1] < Packets) && cycle < Timeout) begin
      int k;

      // go answer, GoLat cycles after the request
      go_done = 1'b0;
      go_ok   = 1'b0;
      if (ask_voq >= 0 && cycle == ask_due) begin
        k       = side(ask_voq);
        go_done = 1'b1;
        go_ok   = chargeable(k);
        go_seq  = 12'(next_seq[k]);
        go_len  = go_ok ? 6'(waiting[k][0]) : 6'd0;
        if (go_ok) begin
          next_seq[k] += waiting[k][0];
          granted_voq.push_back(ask_voq);
          granted_len.push_back(waiting[k].pop_front());
          charged[k]++;
          fresh[k] = 1'b0;
          known[k] = 1'b0;
        end
        ask_voq = -1;
      end

      // cells of the packet in progress, one per slot
      take_data = (cycle % SlotCycles == 0) && pkt_active;
      if (cycle % SlotCycles == 0 && !pkt_active && sent[0] != 0 && sent[0] < Packets)
        empty_slots++;
      if (take_data) begin
        k = side(granted_voq[0]);
        if (cells_taken == 0) begin
          order.push_back(granted_voq[0]);
          known_due[k].push_back(cycle + LookLat);
        end
        cells_taken++;
        if (cells_taken == granted_len[0]) begin
          end_due[k].push_back(cycle + UpdateLat);
          void'(granted_voq.pop_front());
          void'(granted_len.pop_front());
          cells_taken = 0;
          sent[k]++;
        end
      end

      // updates from ing, the length behind a started head and the end of a packet
      for (int s = 0; s < 2; s++) begin
        if (known_due[s].size() != 0 && known_due[s][0] <= cycle) begin
          void'(known_due[s].pop_front());
          known[s] = 1'b1;
        end
        if (end_due[s].size() != 0 && end_due[s][0] <= cycle) begin
          void'(end_due[s].pop_front());
          charged[s]--;
          known[s] = 1'b0;
          fresh[s] = charged[s] == 0;
        end
      end

      @(negedge clk);
      cycle++;
      if (go_valid) begin
        if (ask_voq >= 0) fail("second go while one is outstanding");
        ask_voq = go_voq;
        ask_due = cycle + GoLat - 1;
      end
      show_hints();
    end

    if (sent[0] != Packets || sent[1] != Packets)
      fail($sformatf("sent %0d GC and %0d BE packets of %0d each", sent[0], sent[1], Packets));

    // every GC packet ahead of the BE packets, and no slot left empty between GC packets
    foreach (order[n]) begin
      if (n < Packets) check_word($sformatf("VOQ of packet %0d", n), order[n], GcVoq);
      else check_word($sformatf("VOQ of packet %0d", n), order[n], BeVoq);
    end
    check_word("empty slots between GC packets", empty_slots, 0);
    check_word("parity error", credit_err, 0);
    finish_test();
  end
endmodule
