// A plane dies in mid-packet under full load, the fabric recovers on three planes, and the plane comes back

module tb_top_plane_kill;
  import rsf_tb_pkg::*;

  localparam int PLANE = 1;
  localparam int WINDOW = 1024;
  localparam int STEP = 64;
  localparam int HOLD = 2048;
  localparam real TARGET_GBPS = 4.0;

  initial if (tb_top.h.selected("top_plane_kill")) begin
    longint kill_time;
    longint recovered;
    longint target;
    real baseline;
    real worst;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 700_000;
    tb_top.h.bring_up();
    target = 2 * tb_top.h.cfg.refresh;

    // Long packets first so that the kill cuts packets spread over every plane, then uniform load
    for (int e = 0; e < TB_NUM_EP; e++)
    tb_top.h.queue_random(e, 40, 1024, RSF_MAX_PKT_BYTES, 16'hF, 4'hF);
    fork
      tb_top.h.keep_loaded(16'hF, 40, 4'hF);
    join_none
    tb_top.h.wait_cycles(2_000);
    tb_top.h.worst_rate(16'hF, WINDOW, 2, baseline);
    $display("before the kill the slowest endpoint delivers %0.2f Gb/s over %0d cycles", baseline,
             WINDOW);

    // Recovery is the end of the first full window after the kill at 4 Gb/s on every endpoint
    tb_top.h.kill_mid_packet(PLANE, 4_000, kill_time);
    tb_top.h.measure_recovery(16'hF, WINDOW, STEP, HOLD, TARGET_GBPS, 10 * target, recovered, worst);
    tb_top.h.report_recovery(recovered, worst, WINDOW, target);
    tb_top.h.load_on = 0;

    for (int e = 0; e < TB_NUM_EP; e++)
    tb_top.h.wait_planes(e, 4'hF & ~(4'h1 << PLANE), 4 * tb_top.h.cfg.ka_timeout);

    tb_top.h.plane[PLANE].revive();
    $display("plane %0d revived at cycle %0d", PLANE, tb_top.h.cycle);
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.wait_planes(e, 4'hF, 8 * tb_top.h.cfg.ka_timeout);
    for (int e = 0; e < TB_NUM_EP; e++)
    tb_top.h.queue_random(e, 20, RSF_MIN_PKT_BYTES, 1500, 16'hF, 4'hF);

    tb_top.h.wait_quiescent(400_000, 2 * tb_top.h.cfg.refresh + 512);
    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_plane_kill");
  end
endmodule
