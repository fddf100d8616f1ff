// Random credit traffic with host backpressure and plane latency of 20 to 200 cycles

module tb_top_random;
  import rsf_tb_pkg::*;

  localparam int PACKETS_PER_SOURCE = 80;


  initial if (tb_top.h.selected("top_random")) begin
    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 400_000;
    for (int p = 0; p < TB_NUM_PLANES; p++) begin
      tb_top.h.plane[p].lat_min = 20;
      tb_top.h.plane[p].lat_max = 200;
    end
    tb_top.h.bring_up();

    for (int e = 0; e < TB_NUM_EP; e++) begin
      tb_top.h.drv[e].gap_pct   = 20;
      tb_top.h.mon[e].ready_pct = 60;
      tb_top.h.queue_random(e, PACKETS_PER_SOURCE, RSF_MIN_PKT_BYTES, 1500, 16'hF, 4'hF);
    end

    tb_top.h.wait_quiescent(300_000, 2 * tb_top.h.cfg.refresh + 512);
    tb_top.h.final_checks(1, 1);
    tb_top.h.finish("top_random");
  end
endmodule
