// rsf_rob with a double-bit error in a window table word and in reorder table entries
module tb_rob_ecc;
  import rob_tb_pkg::*;

  `include "rob_bench.svh"

  // The flag must be up no later than two cycles after the word leaves the
  // macro, which is the cycle after the read.
  localparam int Win = 5;
  bit armed_state;
  bit armed_order;
  int state_read_at;
  int order_read_at;
  int state_flag_at;
  int order_flag_at;
  int now;
  bit corrupt[RSF_REORDER_ENTRIES];

  always @(posedge clk) begin
    now++;
    if (armed_state && state_read_at < 0 && harness.dut.u_pipe.issue_any && harness.dut.u_pipe.issue_win == 6'(Win))
      state_read_at = now;
    if (harness.dut.u_out.order_en && harness.dut.u_out.order_we) corrupt[harness.dut.u_out.order_addr] = 0;
    if (armed_order && order_read_at < 0 && harness.dut.u_out.order_en && !harness.dut.u_out.order_we
        && corrupt[harness.dut.u_out.order_addr])
      order_read_at = now;
    if (bus.rob_chk[RSF_CHK_ECC2]) begin
      if (armed_state && state_read_at >= 0 && state_flag_at < 0) state_flag_at = now;
      if (armed_order && order_read_at >= 0 && order_flag_at < 0) order_flag_at = now;
    end
  end

  initial begin
    logic [31:0] word;
    state_read_at = -1;
    order_read_at = -1;
    state_flag_at = -1;
    order_flag_at = -1;
    env = new(bus, "rob_ecc");
    env.reset_and_enable();
    env.open_window(Win, 300);
    env.run(2000);
    if (env.released[Win] == 0) env.fail("no traffic before the injection");

    // two bits of every reorder entry of the window, while cells wait behind a slow plane
    env.plane_stall[0] = 1;
    env.run(300);
    // The corrupted words break the window invariants on purpose
    env.check_chk = 0;
    env.muted = 1;
    $assertoff;
    @(negedge clk);
    for (int k = 0; k < RSF_WINDOW; k++) begin
      harness.dut.u_out.u_order_ram.mem_q[Win*RSF_WINDOW+k] = harness.dut.u_out.u_order_ram.mem_q[Win*RSF_WINDOW+k] ^ 16'h0003;
      corrupt[Win*RSF_WINDOW+k] = 1;
    end
    armed_order = 1;
    env.plane_stall[0] = 0;
    env.run(400);
    env.muted = 0;
    if (order_read_at < 0) env.fail("reorder entry never read after the injection");
    else if (order_flag_at < 0 || order_flag_at - order_read_at > 3)
      env.fail($sformatf("ECC2 flag %0d cycles after the reorder read", order_flag_at - order_read_at));

    // two bits of the window's state word, while no request of the window is in flight
    env.muted = 1;
    env.send_new = 0;
    env.run(1000);
    while (harness.dut.u_pipe.s1_valid && harness.dut.u_pipe.s1_win == 6'(Win) ||
           harness.dut.u_pipe.s2_valid && harness.dut.u_pipe.s2_win == 6'(Win) ||
           harness.dut.u_pipe.s3_valid && harness.dut.u_pipe.s3_win == 6'(Win) ||
           harness.dut.u_pipe.issue_any && harness.dut.u_pipe.issue_win == 6'(Win))
      @(negedge clk);
    word = harness.dut.u_pipe.u_read.u_state.g_slice[0].u_ram.mem_q[Win];
    harness.dut.u_pipe.u_read.u_state.g_slice[0].u_ram.mem_q[Win] = word ^ 32'h0000_0101;
    armed_state = 1;
    env.run(200);
    env.muted = 0;
    if (state_read_at < 0) env.fail("window word never read after the injection");
    else if (state_flag_at < 0 || state_flag_at - state_read_at > 3)
      env.fail($sformatf("ECC2 flag %0d cycles after the state read", state_flag_at - state_read_at));
    $display("rob_ecc: state read %0d flag %0d, reorder read %0d flag %0d", state_read_at, state_flag_at,
             order_read_at, order_flag_at);
    if (env.errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", env.errors);
    $finish;
  end

  initial watchdog(20000);

endmodule
