// Six late superframe pulses under full credit traffic, every packet delivered

module tb_top_late_pulses;
  import rsf_tb_pkg::*;

  localparam int NUM_STEPS = 6;
  localparam int LATE_MIN = 100;
  localparam int LATE_MAX = 3_000;
  localparam int QUEUE_DEPTH = 8;
  localparam int WARM_CYCLES = 4_000;
  localparam bit [15:0] ALL_EP = 16'hF;
  localparam bit [3:0] ALL_CLASSES = 4'hF;

  // Interrupts of one late pulse on every endpoint, cleared afterwards
  task automatic expect_step(int late);
    bit [31:0] status;
    for (int e = 0; e < TB_NUM_EP; e++) begin
      tb_top.h.read_reg(e, RSF_REG_INT_STATUS, status);
      if (!status[RSF_INT_PULSE_OFFGRID] || !status[RSF_INT_PULSE_MISSING])
        tb_top.h.sb.error($sformatf(
                          "ep%0d: INT_STATUS %08x after a pulse %0d cycles late, PULSE_MISSING and PULSE_OFFGRID expected",
                          e, status, late));
      tb_top.h.write_reg(e, RSF_REG_INT_STATUS, status);
      tb_top.h.read_reg(e, RSF_REG_STATUS, status);
      if (!status[RSF_STATUS_LOCKED])
        tb_top.h.sb.error($sformatf("ep%0d lost the lock at a pulse %0d cycles late", e, late));
    end
  endtask

  initial if (tb_top.h.selected("top_late_pulses")) begin
    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 800_000;
    tb_top.h.bring_up();
    tb_top.h.lock_all();
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.write_reg(e, RSF_REG_INT_STATUS, 32'h7FF);

    fork
      tb_top.h.keep_loaded(ALL_EP, QUEUE_DEPTH, ALL_CLASSES);
    join_none
    tb_top.h.wait_cycles(WARM_CYCLES);

    // Each pulse comes late, so every timebase steps back by that much
    for (int n = 0; n < NUM_STEPS; n++) begin
      automatic int late = $urandom_range(LATE_MAX, LATE_MIN);
      automatic longint pulses;
      while (tb_top.h.pulse.next_pulse - tb_top.h.cycle < 4_000) tb_top.h.wait_cycles(16);
      tb_top.h.pulse.next_pulse += late;
      pulses = tb_top.h.pulse.count;
      while (tb_top.h.pulse.count == pulses) tb_top.h.wait_cycles(1);
      $display("pulse %0d cycles late at cycle %0d", late, tb_top.h.cycle);
      tb_top.h.wait_cycles(64);
      expect_step(late);
    end

    tb_top.h.wait_cycles(WARM_CYCLES);
    tb_top.h.load_on = 0;
    tb_top.h.wait_quiescent(200_000, 2 * tb_top.h.cfg.refresh + 512);
    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_late_pulses");
  end
endmodule
