// A plane dies in mid-packet and comes back; lost packets are counted and nothing corrupt is delivered

module tb_top_plane_kill;
  import rsf_tb_pkg::*;

  localparam int PLANE = 1;


  initial if (tb_top.h.selected("top_plane_kill")) begin
    longint kill_time;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 400_000;
    tb_top.h.bring_up();
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.queue_random(e, 60, 1024, RSF_MAX_PKT_BYTES, 16'hF, 4'hF);

    // Kill while multi-cell packets are spread over every plane
    tb_top.h.wait_cycles(3_000);
    kill_time = tb_top.h.cycle;
    tb_top.h.plane[PLANE].kill();
    $display("plane %0d killed at cycle %0d", PLANE, kill_time);
    tb_top.h.wait_cycles(2 * tb_top.h.cfg.refresh);
    for (int e = 0; e < TB_NUM_EP; e++)
    tb_top.h.wait_planes(e, 4'hF & ~(4'h1 << PLANE), 4 * tb_top.h.cfg.ka_timeout);

    tb_top.h.plane[PLANE].revive();
    $display("plane %0d revived at cycle %0d", PLANE, tb_top.h.cycle);
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.wait_planes(e, 4'hF, 8 * tb_top.h.cfg.ka_timeout);
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.queue_random(e, 20, RSF_MIN_PKT_BYTES, 1500, 16'hF, 4'hF);

    tb_top.h.wait_quiescent(300_000, 2 * tb_top.h.cfg.refresh + 512);
    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_plane_kill");
  end
endmodule
