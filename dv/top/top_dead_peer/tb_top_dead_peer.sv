// A destination that loses power must not block its peers' host ports

module tb_top_dead_peer;
  import rsf_tb_pkg::*;

  localparam int VICTIM = 3;
  localparam int SOURCE = 0;


  initial if (tb_top.h.selected("top_dead_peer")) begin
    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 400_000;
    tb_top.h.bring_up();

    // The victim goes dark with best-effort packets queued for it
    tb_top.h.model.ep_dead[VICTIM] = 1;
    tb_top.h.resets.release_at[VICTIM] = tb_top.h.cfg.watchdog_cycles + 1;
    tb_top.h.wait_cycles(2);
    for (int n = 0; n < 200; n++) begin
      void'(tb_top.h.drv[SOURCE].send(VICTIM, 2, $urandom_range(1500, 512)));
      if (n % 10 == 0)
        void'(tb_top.h.drv[SOURCE].send(1 + n / 10 % 2, $urandom_range(3), $urandom_range(1500, 64)));
    end
    for (int e = 1; e < TB_NUM_EP; e++)
    if (e != VICTIM) tb_top.h.queue_random(e, 20, RSF_MIN_PKT_BYTES, 1500, 16'h7, 4'hF);

    tb_top.h.wait_quiescent(150_000, 2 * tb_top.h.cfg.refresh + 512);
    begin
      bit [31:0] flushed;
      tb_top.h.read_reg(SOURCE, RSF_REG_DROP_BASE + 16'(4 * RSF_DROP_ING_FLUSH), flushed);
      $display("ep%0d: s_axis_tready %0b, ING_FLUSH %0d", SOURCE, tb_top.h.s_axis_tready[SOURCE],
               flushed);
    end
    tb_top.h.final_checks(1, 1);
    tb_top.h.finish("top_dead_peer");
  end
endmodule
