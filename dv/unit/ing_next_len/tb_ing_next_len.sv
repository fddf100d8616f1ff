// rsf_ing reporting the length of the packet behind a head that is being sent, and a go for
// that packet while the head is still busy
module tb_ing_next_len;

  localparam int GO_LAT = 4;
  localparam int SLOT = 4;
  localparam int QUEUED_VOQ = 4;
  localparam int LATE_VOQ = 9;

  `include "ing_dut.svh"

  // Length behind the head as last reported per VOQ, and the pops of each VOQ so far
  int reported[64];
  int pops[64];

  always @(negedge clk) begin
    if (rst_n && ing_voq_upd_valid && ing_voq_upd_next_len != 0)
      reported[ing_voq_upd_voq] = int'(ing_voq_upd_next_len);
  end

  task automatic send_packet(int dest, int class_index, int cells);
    int bytes = cells * 64;
    int beats = bytes / 16;
    for (int beat = 0; beat < beats; beat++) begin
      @(negedge clk);
      s_axis_tvalid = 1;
      s_axis_tdest  = 4'(dest);
      s_axis_tuser  = 2'(class_index);
      s_axis_tlast  = beat == beats - 1;
      s_axis_tkeep  = 16'hFFFF;
      s_axis_tdata  = {4{$urandom}};
      #1;
      while (!s_axis_tready) begin
        @(negedge clk);
        #1;
      end
    end
    @(negedge clk);
    s_axis_tvalid = 0;
  endtask

  // A go answered ok GO_LAT cycles later, as rsf_crd gives it
  task automatic go(int voq);
    @(negedge clk);
    spr_go_valid = 1;
    spr_go_voq   = 6'(voq);
    @(negedge clk);
    spr_go_valid = 0;
    repeat (GO_LAT - 1) @(negedge clk);
    crd_go_done = 1;
    crd_go_ok   = 1;
    @(negedge clk);
    crd_go_done = 0;
    crd_go_ok   = 0;
  endtask

  task automatic pop(int voq);
    @(negedge clk);
    spr_pop_valid = 1;
    spr_pop_voq   = 6'(voq);
    @(negedge clk);
    spr_pop_valid = 0;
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
    repeat (5) @(negedge clk);
    rst_n = 1;
    repeat (2100) @(negedge clk);

    // Three packets queued before the first go. The walk finds the second packet, and a go
    // given while the head is sent charges it, so it is busy from the head's EOP pop on.
    send_packet(QUEUED_VOQ / 4, QUEUED_VOQ % 4, 20);
    send_packet(QUEUED_VOQ / 4, QUEUED_VOQ % 4, 9);
    send_packet(QUEUED_VOQ / 4, QUEUED_VOQ % 4, 14);
    repeat (20) @(negedge clk);
    go(QUEUED_VOQ);
    fork
      pop_packet(QUEUED_VOQ, 20, 9);
      begin
        wait (reported[QUEUED_VOQ] == 9);
        go(QUEUED_VOQ);
      end
    join
    if (!dut.u_voq.busy[QUEUED_VOQ]) fail("head charged behind the last one is not busy");
    pop_packet(QUEUED_VOQ, 9, 14);
    if (dut.u_voq.busy[QUEUED_VOQ]) fail("head that had no go is busy");
    go(QUEUED_VOQ);
    pop_packet(QUEUED_VOQ, 14, 0);

    // A packet appended behind a head that is being sent is reported with its append
    send_packet(LATE_VOQ / 4, LATE_VOQ % 4, 12);
    repeat (20) @(negedge clk);
    go(LATE_VOQ);
    fork
      pop_packet(LATE_VOQ, 12, 5);
      begin
        wait (pops[LATE_VOQ] == 3);
        send_packet(LATE_VOQ / 4, LATE_VOQ % 4, 5);
      end
    join
    go(LATE_VOQ);
    pop_packet(LATE_VOQ, 5, 0);

    repeat (50) @(negedge clk);
    if (ing_voq_nonempty != '0) fail($sformatf("VOQs left non-empty: %h", ing_voq_nonempty));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #(10 * 100000);
    $fatal(1, "watchdog timeout");
  end

endmodule
