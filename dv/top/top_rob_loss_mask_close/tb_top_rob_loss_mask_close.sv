// A slow plane leaves the active plane mask under full credit load, comes back and leaves again,
// with every packet counted

module tb_top_rob_loss_mask_close;
  import rsf_tb_pkg::*;

  localparam int SLOW = 3;
  localparam bit [3:0] NARROW = 4'hF & ~(4'h1 << SLOW);

  // The load gets a process of its own, because commit_all waits for every child of its caller
  bit load_start;

  initial begin
    wait (load_start);
    tb_top.h.keep_loaded(16'hF, 40, 4'hF);
  end

  initial if (tb_top.h.selected("top_rob_loss_mask_close")) begin
    longint boundary;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 900_000;
    for (int p = 0; p < TB_NUM_PLANES; p++) begin
      tb_top.h.plane[p].lat_min = p == SLOW ? 190 : 20;
      tb_top.h.plane[p].lat_max = p == SLOW ? 200 : 30;
    end
    tb_top.h.bring_up();
    load_start = 1;
    tb_top.h.wait_cycles(4_000);

    for (int round = 0; round < 2; round++) begin
      tb_top.h.commit_all(16'hF, RSF_REG_PLANE_MASK, NARROW, RSF_REG_ACT_PLANE_MASK, boundary);
      for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.wait_planes(e, NARROW, 2_000);
      tb_top.h.wait_cycles(6_000);
      tb_top.h.commit_all(16'hF, RSF_REG_PLANE_MASK, 4'hF, RSF_REG_ACT_PLANE_MASK, boundary);
      for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.wait_planes(e, 4'hF, 2_000);
      tb_top.h.wait_cycles(6_000);
    end

    tb_top.h.load_on = 0;
    tb_top.h.wait_quiescent(400_000, 2 * tb_top.h.cfg.refresh + 512);
    tb_top.h.final_checks(1, 1);
    tb_top.h.finish("top_rob_loss_mask_close");
  end
endmodule
