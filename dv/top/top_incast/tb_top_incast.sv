// Three sources into one destination, every class, nothing dropped

module tb_top_incast;
  import rsf_tb_pkg::*;

  localparam int PACKETS_PER_SOURCE = 120;
  localparam int SINK = 0;


  initial if (tb_top.h.selected("top_incast")) begin
    longint start;
    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 400_000;
    tb_top.h.bring_up();

    start = tb_top.h.cycle;
    for (int e = 0; e < TB_NUM_EP; e++)
    if (e != SINK)
      tb_top.h.queue_random(e, PACKETS_PER_SOURCE, RSF_MIN_PKT_BYTES, 1500, 16'h1 << SINK, 4'hF);

    tb_top.h.wait_quiescent(300_000, 0);
    $display("incast: %0d bytes into ep%0d, %.3f Gb/s over the run", tb_top.h.sb.delivered_bytes[SINK],
             SINK,
             real'(tb_top.h.sb.delivered_bytes[SINK]) * 8.0 * 64.0e6 / real'(tb_top.h.cycle - start) / 1.0e9);
    tb_top.h.wait_cycles(2 * tb_top.h.cfg.refresh + 512);
    tb_top.h.final_checks(1, 1);
    tb_top.h.finish("top_incast");
  end
endmodule
