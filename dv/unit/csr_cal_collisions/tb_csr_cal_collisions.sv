// rsf_csr with rsf_cal behind it: arm writes that meet a superframe boundary
module tb_csr_cal_collisions;

  // far enough before the boundary for any judging lead
  localparam int PLAINLY_BEFORE = -40;
  localparam logic [47:0] LOAD_BASE = 48'h0000_7000_0000;

  `include "csr_cal_dut.svh"

  // A write whose access cycle is the given cycle, counted at the negative edge
  task automatic write_in_cycle(longint access, logic [15:0] addr, logic [31:0] data);
    do begin
      @(negedge clk);
      #1;
    end while (cycle < access - 2);
    if (cycle != access - 2) fail("test error: access cycle missed");
    transfer(1'b1, addr, data);
    if (read_error) fail($sformatf("write to %04x refused", addr));
  endtask

  function automatic longint next_boundary();
    longint boundary = last_boundary;
    while (boundary < cycle + 400) boundary += SF_CYCLES;
    return boundary;
  endfunction

  // An arm written at an offset from a boundary, and the boundary that takes
  // it. The event may follow its boundary by a few cycles.
  task automatic arm_at(string what, logic [15:0] addr, int offset);
    longint boundary = next_boundary();
    longint taken;
    longint before_swap = last_swap;
    longint before_load = last_load;
    logic [47:0] value = LOAD_BASE + 48'(offset + 100) * 48'h1_0000;
    if (addr == 16'h088) begin
      transfer(1'b1, 16'h080, value[31:0]);
      transfer(1'b1, 16'h084, {16'h0, value[47:32]});
    end
    write_in_cycle(boundary + offset, addr, 32'h1);
    while (cycle < boundary + 2 * SF_CYCLES + 10 &&
           (addr == 16'h094 ? last_swap == before_swap : last_load == before_load))
      @(negedge clk);
    taken = addr == 16'h094 ? last_swap : last_load;
    if (taken - boundary >= 0 && taken - boundary <= 8) taken = boundary;
    else if (taken - boundary - SF_CYCLES >= 0 && taken - boundary - SF_CYCLES <= 8)
      taken = boundary + SF_CYCLES;
    if (taken == (addr == 16'h094 ? before_swap : before_load))
      fail($sformatf("%s written at offset %0d never taken", what, offset));
    else if (offset >= 0 && taken != boundary + SF_CYCLES)
      fail($sformatf("%s written %0d cycles after the boundary in cycle %0d taken in cycle %0d, not at the following boundary",
                     what, offset, boundary, taken));
    else if (offset <= PLAINLY_BEFORE && taken != boundary)
      fail($sformatf("%s written %0d cycles before the boundary in cycle %0d taken in cycle %0d", what,
                     -offset, boundary, taken));
    else if (taken != boundary && taken != boundary + SF_CYCLES)
      fail($sformatf("%s written at offset %0d taken in cycle %0d, boundaries %0d and %0d", what, offset,
                     taken, boundary, boundary + SF_CYCLES));
    if (addr == 16'h088 && boundary_time.exists(taken) && boundary_time[taken] != value)
      fail($sformatf("timebase %h at the boundary of the load, TB_LOAD held %h", boundary_time[taken], value));
    $display("%s written at offset %0d taken %0s", what, offset,
             taken == boundary ? "at that boundary" : "at the following boundary");
    transfer(1'b0, addr, '0);
    if (read_data != 32'h0) fail($sformatf("%s still reads %h after it was taken", what, read_data));
  endtask

  initial begin
    start_up();

    // TB_CTRL.ARM and the pulse, then CAL_CTRL.ARM and the boundary
    arm_at("TB_CTRL.ARM", 16'h088, PLAINLY_BEFORE);
    arm_at("TB_CTRL.ARM", 16'h088, 0);
    arm_at("TB_CTRL.ARM", 16'h088, -1);
    arm_at("TB_CTRL.ARM", 16'h088, 1);
    arm_at("CAL_CTRL.ARM", 16'h094, PLAINLY_BEFORE);
    arm_at("CAL_CTRL.ARM", 16'h094, 0);
    arm_at("CAL_CTRL.ARM", 16'h094, -1);
    arm_at("CAL_CTRL.ARM", 16'h094, 1);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #(10 * 20 * SF_CYCLES);
    $fatal(1, "watchdog timeout");
  end

endmodule
