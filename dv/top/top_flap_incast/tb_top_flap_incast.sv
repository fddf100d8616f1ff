// Three sources into one destination while a fourth plane goes down and up; only packets that had a cell in the flapping plane may be lost

module tb_top_flap_incast;
  import rsf_tb_pkg::*;

  localparam int SINK = 3;
  localparam int FLAPPER = 2;
  localparam int PACKETS_PER_SOURCE = 150;

  initial if (tb_top.h.selected("top_flap_incast")) begin
    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 600_000;
    tb_top.h.bring_up();

    for (int e = 0; e < TB_NUM_EP; e++)
    if (e != SINK)
      tb_top.h.queue_random(e, PACKETS_PER_SOURCE, RSF_MIN_PKT_BYTES, 1500, 16'h1 << SINK, 4'hF);
    tb_top.h.wait_cycles(3_000);

    // Short blips that no endpoint notices, then outages long enough to take the plane down
    tb_top.h.flap(FLAPPER, 200, 1_500, 2);
    tb_top.h.flap(FLAPPER, 3 * tb_top.h.cfg.ka_timeout, 6_000, 3);
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.wait_planes(e, 4'hF, 8 * tb_top.h.cfg.ka_timeout);

    // The scoreboard fails any missing packet that lost no cell in the plane
    tb_top.h.wait_quiescent(300_000, 2 * tb_top.h.cfg.refresh + 512);
    $display("cells lost inside plane %0d: %0d", FLAPPER,
             tb_top.h.plane[FLAPPER].killed_cells + tb_top.h.plane[FLAPPER].dead_link_losses);
    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_flap_incast");
  end
endmodule
