// A 32-cell packet has cells in the plane that dies and on the planes that live; it must be dropped whole

module tb_top_split_dying;
  import rsf_tb_pkg::*;

  localparam int SOURCE = 0;
  localparam int SINK = 1;
  localparam int CLASS = 1;
  localparam int PLANE = 2;

  initial if (tb_top.h.selected("top_split_dying")) begin
    int flow;
    int split;
    longint kill_time;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 500_000;
    tb_top.h.bring_up();
    flow = rsf_flow(SOURCE, SINK, CLASS);
    for (int n = 0; n < 40; n++) void'(tb_top.h.drv[SOURCE].send(SINK, CLASS, RSF_MAX_PKT_BYTES));
    tb_top.h.queue_random(2, 40, RSF_MIN_PKT_BYTES, 1500, 16'h8, 4'hF);
    tb_top.h.wait_cycles(2_000);

    // Kill while a cell before the EOP waits in the plane, so the rest of its packet is on other planes
    while (tb_top.h.plane[PLANE].queued_cells(SOURCE, SINK, CLASS, 1) == 0) tb_top.h.wait_cycles(1);
    kill_time = tb_top.h.cycle;
    tb_top.h.plane[PLANE].kill();
    $display("plane %0d killed at cycle %0d", PLANE, kill_time);

    split = 0;
    foreach (tb_top.h.model.pending[flow][i]) if (tb_top.h.model.pending[flow][i].must_lose) split++;
    if (split == 0) tb_top.h.sb.error("no packet of the flow lost a cell in the dead plane");

    tb_top.h.wait_quiescent(300_000, 2 * tb_top.h.cfg.refresh + 512);
    $display("%0d packets of flow %0d>%0d c%0d lost a cell in plane %0d", split, SOURCE, SINK, CLASS,
             PLANE);
    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_split_dying");
  end
endmodule
