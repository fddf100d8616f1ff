// Unit test of rsf_spr_credit: a GC VOQ with cells behind its charged packet keeps BE gos back
module tb_spr_gc_hold;

  `include "lib_tb_check.svh"

  localparam int GoLat = 4;
  localparam int GcVoq = 4;
  localparam int BeVoq = 6;
  localparam int HoldCycles = 80;

  `include "spr_credit_dut.svh"

  assign nonempty = 64'h1 << GcVoq | 64'h1 << BeVoq;

  // The next go, answered ok GoLat cycles later with len cells. Like rsf_crd, the hints of
  // the charged VOQ change in the cycle after the answer: no longer eligible, and marked
  // while cells wait behind the packet.
  task automatic take_go(int voq, int len, bit behind);
    int waited = 0;
    while (!go_valid && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    if (!go_valid) fail($sformatf("no go for VOQ %0d", voq));
    else check_word("go VOQ", go_voq, voq);
    repeat (GoLat - 1) @(negedge clk);
    go_done = 1'b1;
    go_ok   = 1'b1;
    go_seq  = 12'(voq * 64);
    go_len  = 6'(len);
    @(negedge clk);
    go_done = 1'b0;
    go_ok   = 1'b0;
    elig[go_voq] = 1'b0;
    more[go_voq] = behind;
  endtask

  // No go at all for the given number of cycles, while cells of the packet go out
  task automatic no_go(int cycles);
    for (int n = 0; n < cycles; n++) begin
      take_data = (n % 4 == 0) && pkt_active;
      @(negedge clk);
      if (go_valid) fail($sformatf("go for VOQ %0d while the GC VOQ is marked", go_voq));
    end
    take_data = 1'b0;
  endtask

  initial begin
    rst_n     = 1'b0;
    elig      = 64'h1 << GcVoq | 64'h1 << BeVoq;
    more      = '0;
    go_done   = 1'b0;
    go_ok     = 1'b0;
    go_seq    = '0;
    go_len    = '0;
    take_data = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Both eligible: GC first, and the BE VOQ gets no go while the GC VOQ is marked, also
    // after the packet's last cell has gone
    take_go(GcVoq, 3, 1'b1);
    no_go(HoldCycles);
    check_word("packet in progress after its cells", pkt_active, 0);

    // The update that clears the mark gives the new head's hint in the same cycle
    more[GcVoq] = 1'b0;
    elig[GcVoq] = 1'b1;
    take_go(GcVoq, 2, 1'b1);
    check_word("packet VOQ", pkt_voq, GcVoq);

    // Its first pop shows nothing behind, so the BE packet is charged behind it
    take_data = 1'b1;
    @(negedge clk);
    take_data = 1'b0;
    repeat (3) @(negedge clk);
    more[GcVoq] = 1'b0;
    take_go(BeVoq, 2, 1'b0);
    check_word("packet VOQ", pkt_voq, GcVoq);

    check_word("parity error", credit_err, 0);
    finish_test();
  end
endmodule
