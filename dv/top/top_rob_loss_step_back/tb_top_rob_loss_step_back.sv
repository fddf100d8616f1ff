// Six late superframe pulses, each stepping every timebase back, under full credit load with every
// packet counted

module tb_top_rob_loss_step_back;
  import rsf_tb_pkg::*;

  localparam int PULSES = 6;
  localparam int LATE_MIN = 100;
  localparam int LATE_MAX = 3_000;

  initial if (tb_top.h.selected("top_rob_loss_step_back")) begin
    bit [31:0] status;
    longint pulses;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 900_000;
    tb_top.h.bring_up();
    tb_top.h.lock_all();
    fork
      tb_top.h.keep_loaded(16'hF, 40, 4'hF);
    join_none
    tb_top.h.wait_cycles(4_000);

    // Each pulse comes after the expected boundary has passed without one
    for (int n = 0; n < PULSES; n++) begin
      automatic int late = $urandom_range(LATE_MAX, LATE_MIN);
      while (tb_top.h.pulse.next_pulse - tb_top.h.cycle < 4_000) tb_top.h.wait_cycles(16);
      tb_top.h.pulse.next_pulse += late;
      pulses = tb_top.h.pulse.count;
      while (tb_top.h.pulse.count == pulses) tb_top.h.wait_cycles(1);
      tb_top.h.wait_cycles(64);
      for (int e = 0; e < TB_NUM_EP; e++) begin
        tb_top.h.read_reg(e, RSF_REG_INT_STATUS, status);
        if (!status[RSF_INT_PULSE_OFFGRID] || !status[RSF_INT_PULSE_MISSING])
          tb_top.h.sb.error($sformatf("ep%0d: INT_STATUS %08x after a pulse %0d cycles late", e,
                                      status, late));
        tb_top.h.write_reg(e, RSF_REG_INT_STATUS, status);
      end
      $display("pulse %0d came %0d cycles late at cycle %0d", n, late, tb_top.h.cycle);
    end

    tb_top.h.wait_cycles(4_000);
    tb_top.h.load_on = 0;
    tb_top.h.wait_quiescent(400_000, 2 * tb_top.h.cfg.refresh + 512);
    tb_top.h.final_checks(1, 1);
    tb_top.h.finish("top_rob_loss_step_back");
  end
endmodule
