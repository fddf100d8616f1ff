// rsf_ing reporting the length of the packet behind a head that is being sent, and a go for
// that packet while the head is still busy
module tb_ing_next_len;

  localparam int SLOT = 4;
  localparam int QUEUED_VOQ = 4;
  localparam int LATE_VOQ = 9;

  `include "ing_dut.svh"
  `include "unit_end.svh"
  `include "ing_host.svh"

  // Length behind the head as last reported per VOQ, and the pops of each VOQ so far
  int reported[64];
  int pops[64];

  always @(negedge clk) begin
    if (rst_n && ing_voq_upd_valid && ing_voq_upd_next_len != 0)
      reported[ing_voq_upd_voq] = int'(ing_voq_upd_next_len);
  end

  task automatic pop(int voq);
    pop_cell(voq, 2'd0, 0);
    pops[voq]++;
    repeat (SLOT - 2) @(negedge clk);
  endtask

  // Pops a packet of the given cells and checks, before its last pop, the length reported
  // behind it
  task automatic pop_packet(int voq, int cells, int behind);
    for (int index = 0; index < cells; index++) begin
      if (index == cells - 1 && reported[voq] != behind)
        fail($sformatf(
             "VOQ %0d before the last pop of its %0d-cell head: %0d reported behind, %0d queued",
             voq,
             cells,
             reported[voq],
             behind
             ));
      pop(voq);
    end
    reported[voq] = 0;
    repeat (4) @(negedge clk);
  endtask

  initial begin
    reset_inputs();
    foreach (reported[voq]) begin
      reported[voq] = 0;
      pops[voq] = 0;
    end
    release_reset();

    // Three packets queued before the first go. The walk finds the second packet, and a go
    // given while the head is sent charges it, so it is busy from the head's EOP pop on.
    send_packet(QUEUED_VOQ / 4, QUEUED_VOQ % 4, 20 * 64);
    send_packet(QUEUED_VOQ / 4, QUEUED_VOQ % 4, 9 * 64);
    send_packet(QUEUED_VOQ / 4, QUEUED_VOQ % 4, 14 * 64);
    repeat (20) @(negedge clk);
    give_go(QUEUED_VOQ);
    fork
      pop_packet(QUEUED_VOQ, 20, 9);
      begin
        wait (reported[QUEUED_VOQ] == 9);
        give_go(QUEUED_VOQ);
      end
    join
    if (!dut.u_voq.busy[QUEUED_VOQ]) fail("head charged behind the last one is not busy");
    pop_packet(QUEUED_VOQ, 9, 14);
    if (dut.u_voq.busy[QUEUED_VOQ]) fail("head that had no go is busy");
    give_go(QUEUED_VOQ);
    pop_packet(QUEUED_VOQ, 14, 0);

    // A packet appended behind a head that is being sent is reported with its append
    send_packet(LATE_VOQ / 4, LATE_VOQ % 4, 12 * 64);
    repeat (20) @(negedge clk);
    give_go(LATE_VOQ);
    fork
      pop_packet(LATE_VOQ, 12, 5);
      begin
        wait (pops[LATE_VOQ] == 3);
        send_packet(LATE_VOQ / 4, LATE_VOQ % 4, 5 * 64);
      end
    join
    give_go(LATE_VOQ);
    pop_packet(LATE_VOQ, 5, 0);

    repeat (50) @(negedge clk);
    if (ing_voq_nonempty != '0) fail($sformatf("VOQs left non-empty: %h", ing_voq_nonempty));
    end_test(errors);
  end

  initial watchdog(100000);

endmodule
