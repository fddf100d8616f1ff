// rsf_ing flush walk and disable against whole packets. +test= picks the case:
//   ing_flush_loss_ends      a peer's loss ends while the walk is inside a packet
//   ing_flush_pkt_end        the head packet being flushed is not reported as a head
//   ing_disable_mid_packet   ENABLE clears with one packet half popped and one charged
module tb_ing_flush;

  localparam int POP_LAT = 3;
  localparam int UPD_LAT = 2;
  localparam int FLUSH = 7;
  localparam int PEER = 1;

  `include "ing_dut.svh"
  `include "ing_host.svh"

  string  test_name;
  int     flushed = 0;
  int     packets_in = 0;
  // Cells returned after pops, in order: {sop, eop}
  bit     ret_sop[$];
  bit     ret_eop[$];
  // Per VOQ, updates seen: cells, head length, head_new
  int     upd_cells[64];
  int     upd_len[64];
  int     upd_count[64];
  // The testbench pops, so a started head is its own
  bit     serving = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      if (ing_drop_evt[FLUSH]) flushed++;
      if (ing_pkt_in_evt) packets_in++;
      if (ing_chk != '0) fail($sformatf("checker flags %b", ing_chk));
      if (ing_cell_valid) begin
        ret_sop.push_back(ing_cell_sop);
        ret_eop.push_back(ing_cell_eop);
      end
      if (ing_voq_upd_valid) begin
        automatic int v = int'(ing_voq_upd_voq);
        upd_cells[v] = int'(ing_voq_upd_cells);
        upd_len[v]   = int'(ing_voq_upd_head_len);
        upd_count[v]++;
        // Outside a packet in progress, a head with no cells queued is no
        // head to send
        if (!serving && ing_voq_upd_cells == 0 && ing_voq_upd_head_len != 0)
          fail($sformatf("VOQ %0d update: no cells queued, head length %0d", v,
                         ing_voq_upd_head_len));
      end
    end
  end

  task automatic pop(int voq);
    pop_cell(voq, 2'($urandom), 3);
  endtask

  // Serves the VOQ packet by packet, as rsf_spr does after each go, until it
  // is empty, and checks that every packet starts with its SOP
  task automatic serve_all(int voq, int cells_per_packet, output int cells_popped);
    cells_popped = 0;
    serving = 1;
    ret_sop.delete();
    ret_eop.delete();
    while (ing_voq_nonempty[voq] && cells_popped < 200) begin
      give_go(voq);
      for (int i = 0; i < cells_per_packet; i++) pop(voq);
      cells_popped += cells_per_packet;
      repeat (POP_LAT + UPD_LAT + 2) @(negedge clk);
    end
    serving = 0;
    foreach (ret_sop[i]) begin
      if (ret_sop[i] != (i % cells_per_packet == 0) ||
          ret_eop[i] != (i % cells_per_packet == cells_per_packet - 1))
        fail($sformatf("VOQ %0d cell %0d after the flush: sop %0b eop %0b", voq, i, ret_sop[i],
                       ret_eop[i]));
    end
  endtask

  task automatic wait_packets(int count);
    for (int i = 0; i < 2000 && packets_in < count; i++) @(negedge clk);
    if (packets_in < count) fail($sformatf("%0d packets taken, expected %0d", packets_in, count));
    repeat (20) @(negedge clk);
  endtask

  // Three packets of 10 cells; the loss ends after four cells of the first
  // are flushed. The walk must take that packet to its EOP and stop there.
  task automatic loss_ends();
    localparam int Voq = PEER * 4;
    int popped;
    for (int k = 0; k < 3; k++) send_packet(PEER, 0, 640, .numbered(1));
    wait_packets(3);
    crd_peer_lost[PEER] = 1;
    while (flushed < 4) @(negedge clk);
    crd_peer_lost[PEER] = 0;
    repeat (200) @(negedge clk);
    $display("loss ended after 4 flushed cells, %0d cells flushed in all", flushed);
    if (flushed % 10 != 0) fail($sformatf("%0d cells flushed, not whole 10-cell packets", flushed));
    if (flushed == 0 || flushed == 30) fail($sformatf("%0d cells flushed", flushed));
    if (upd_len[Voq] != 10 || upd_cells[Voq] != 30 - flushed)
      fail($sformatf("VOQ %0d last update: cells %0d head length %0d, expected %0d 10", Voq,
                     upd_cells[Voq], upd_len[Voq], 30 - flushed));
    serve_all(Voq, 10, popped);
    if (popped + flushed != 30)
      fail($sformatf("%0d cells popped and %0d flushed of 30", popped, flushed));
  endtask

  // One packet of 4 cells for a lost peer. While it is being flushed the
  // updates must not name it as a head packet: backlog 0, head length 0.
  task automatic pkt_end();
    localparam int Voq = PEER * 4 + 1;
    send_packet(PEER, 1, 256, .numbered(1));
    wait_packets(1);
    upd_count[Voq] = 0;
    crd_peer_lost[PEER] = 1;
    repeat (100) @(negedge clk);
    crd_peer_lost[PEER] = 0;
    if (flushed != 4) fail($sformatf("%0d cells flushed, expected 4", flushed));
    if (upd_count[Voq] != 4) fail($sformatf("%0d updates during the flush, expected 4", upd_count[Voq]));
    if (ing_voq_nonempty[Voq]) fail("VOQ not empty after the flush");
  endtask

  // VOQ 4 has 3 packets of 6 cells, two of them popped; VOQ 9 has two of 3
  // cells and its head is charged (go given, nothing popped). ENABLE clears.
  // The rest of the started packet and the charged one are flushed whole,
  // and after the enable the packets behind them go out from their SOP.
  task automatic disable_mid_packet();
    localparam int VoqA = PEER * 4;
    localparam int VoqB = 2 * 4 + 1;
    int popped;
    for (int k = 0; k < 3; k++) send_packet(PEER, 0, 384, .numbered(1));
    for (int k = 0; k < 2; k++) send_packet(2, 1, 192, .numbered(1));
    wait_packets(5);
    serving = 1;
    give_go(VoqA);
    for (int i = 0; i < 6; i++) pop(VoqA);
    give_go(VoqA);
    pop(VoqA);
    pop(VoqA);
    give_go(VoqB);
    @(negedge clk);
    csr_enable = 0;
    repeat (10) @(negedge clk);
    serving = 0;
    repeat (20) @(negedge clk);
    csr_enable = 1;
    repeat (200) @(negedge clk);
    $display("%0d cells flushed at the disable", flushed);
    if (flushed != 4 + 3)
      fail($sformatf("%0d cells flushed, expected the 4 left of the started packet and 3 charged",
                     flushed));
    if (upd_len[VoqA] != 6 || upd_cells[VoqA] != 6 || upd_len[VoqB] != 3 || upd_cells[VoqB] != 3)
      fail($sformatf("last updates: VOQ %0d cells %0d len %0d, VOQ %0d cells %0d len %0d", VoqA,
                     upd_cells[VoqA], upd_len[VoqA], VoqB, upd_cells[VoqB], upd_len[VoqB]));
    serve_all(VoqA, 6, popped);
    if (popped != 6) fail($sformatf("VOQ %0d: %0d cells after the enable, expected 6", VoqA, popped));
    serve_all(VoqB, 3, popped);
    if (popped != 3) fail($sformatf("VOQ %0d: %0d cells after the enable, expected 3", VoqB, popped));
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test=<name> given");
    reset_inputs();
    release_reset();
    case (test_name)
      "ing_flush_loss_ends": loss_ends();
      "ing_flush_pkt_end": pkt_end();
      "ing_disable_mid_packet": disable_mid_packet();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    repeat (50) @(negedge clk);
    if (ing_voq_nonempty != '0) fail("VOQs not empty at the end");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
