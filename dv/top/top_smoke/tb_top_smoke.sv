// A few packets of every credit class between every pair of endpoints

module tb_top_smoke;
  import rsf_tb_pkg::*;

  localparam int PACKETS_PER_FLOW = 3;


  initial if (tb_top.h.selected("top_smoke")) begin
    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 150_000;
    tb_top.h.bring_up();

    for (int n = 0; n < PACKETS_PER_FLOW; n++)
    for (int s = 0; s < TB_NUM_EP; s++)
    for (int d = 0; d < TB_NUM_EP; d++)
    for (int c = 0; c < RSF_NUM_CLASSES; c++)
    if (s != d) void'(tb_top.h.drv[s].send(d, c, n == 0 ? RSF_MIN_PKT_BYTES : $urandom_range(65, 700)));

    tb_top.h.wait_quiescent(60_000, 2 * tb_top.h.cfg.refresh + 512);
    tb_top.h.final_checks(1, 1);
    tb_top.h.finish("top_smoke");
  end
endmodule
