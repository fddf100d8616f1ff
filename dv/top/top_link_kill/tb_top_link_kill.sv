// Only the link from one plane to one endpoint dies under full load, and every endpoint must be back at 4 Gb/s

module tb_top_link_kill;
  import rsf_tb_pkg::*;

  localparam int VICTIM = 2;
  localparam int PLANE = 3;
  localparam int WINDOW = 1024;
  localparam int STEP = 64;
  localparam int HOLD = 2048;
  localparam real TARGET_GBPS = 4.0;

  initial if (tb_top.h.selected("top_link_kill")) begin
    longint kill_time;
    longint recovered;
    longint target;
    longint grace;
    longint losses_at_grace;
    real worst;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 700_000;
    tb_top.h.bring_up();
    target = 2 * tb_top.h.cfg.refresh;
    fork
      tb_top.h.keep_loaded(16'hF, 40, 4'hF);
    join_none
    tb_top.h.wait_cycles(4_000);

    // Cells queued in the plane toward the victim are lost with the link
    while (tb_top.h.plane[PLANE].out_queue[VICTIM].size() == 0) tb_top.h.wait_cycles(1);
    kill_time = tb_top.h.cycle;
    tb_top.h.plane[PLANE].kill_link(VICTIM, 1);
    $display("link from plane %0d to ep%0d killed at cycle %0d", PLANE, VICTIM, kill_time);
    tb_top.h.measure_recovery(16'hF, WINDOW, STEP, HOLD, TARGET_GBPS, 10 * target, recovered, worst);
    tb_top.h.report_recovery(recovered, worst, WINDOW, target);
    tb_top.h.load_on = 0;

    // After the keepalive timeout and one refresh period nothing may enter the dead link
    grace = tb_top.h.cfg.ka_timeout + tb_top.h.cfg.refresh + 256;
    while (tb_top.h.cycle < kill_time + grace) tb_top.h.wait_cycles(1);
    losses_at_grace = tb_top.h.plane[PLANE].dead_link_losses;
    tb_top.h.wait_planes(VICTIM, 4'hF & ~(4'h1 << PLANE), 4 * tb_top.h.cfg.ka_timeout);
    tb_top.h.wait_cycles(4_000);
    if (tb_top.h.plane[PLANE].dead_link_losses != losses_at_grace)
      tb_top.h.sb.error($sformatf(
                        "peers still sent %0d cells toward ep%0d on plane %0d after %0d cycles",
                        tb_top.h.plane[PLANE].dead_link_losses - losses_at_grace,
                        VICTIM,
                        PLANE,
                        grace
                        ));

    tb_top.h.plane[PLANE].revive_link(VICTIM);
    tb_top.h.wait_planes(VICTIM, 4'hF, 8 * tb_top.h.cfg.ka_timeout);
    tb_top.h.wait_quiescent(400_000, 2 * tb_top.h.cfg.refresh + 512);
    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_link_kill");
  end
endmodule
