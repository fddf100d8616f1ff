// A slow plane leaves the active plane mask under full credit traffic, every packet delivered

module tb_top_mask_slow_plane;
  import rsf_tb_pkg::*;

  localparam int SLOW_PLANE = 2;
  localparam int SLOW_MIN = 190;
  localparam int SLOW_MAX = 200;
  localparam int FAST_MIN = 20;
  localparam int FAST_MAX = 30;
  localparam int ROUNDS = 3;
  localparam int QUEUE_DEPTH = 8;
  localparam int LOADED_CYCLES = 6_000;
  localparam bit [15:0] ALL_EP = 16'hF;
  localparam bit [3:0] ALL_CLASSES = 4'hF;
  localparam bit [3:0] ALL_PLANES = 4'hF;
  localparam bit [3:0] NARROW = ALL_PLANES & ~(4'h1 << SLOW_PLANE);

  // The load runs in a process of its own, because the commits wait for every fork of their caller
  bit load_start;

  initial begin
    wait (load_start);
    tb_top.h.keep_loaded(ALL_EP, QUEUE_DEPTH, ALL_CLASSES);
  end

  initial if (tb_top.h.selected("top_mask_slow_plane")) begin
    longint boundary;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 800_000;
    for (int p = 0; p < TB_NUM_PLANES; p++) begin
      tb_top.h.plane[p].lat_min = p == SLOW_PLANE ? SLOW_MIN : FAST_MIN;
      tb_top.h.plane[p].lat_max = p == SLOW_PLANE ? SLOW_MAX : FAST_MAX;
    end
    tb_top.h.bring_up();

    load_start = 1;
    tb_top.h.wait_cycles(LOADED_CYCLES);

    // The slow plane leaves the mask at one boundary on every endpoint, then comes back
    for (int round = 0; round < ROUNDS; round++) begin
      tb_top.h.commit_all(ALL_EP, RSF_REG_PLANE_MASK, NARROW, RSF_REG_ACT_PLANE_MASK, boundary);
      for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.wait_planes(e, NARROW, 2_000);
      tb_top.h.wait_cycles(LOADED_CYCLES);
      tb_top.h.commit_all(ALL_EP, RSF_REG_PLANE_MASK, ALL_PLANES, RSF_REG_ACT_PLANE_MASK, boundary);
      for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.wait_planes(e, ALL_PLANES, 2_000);
      tb_top.h.wait_cycles(LOADED_CYCLES);
    end

    tb_top.h.load_on = 0;
    tb_top.h.wait_quiescent(200_000, 2 * tb_top.h.cfg.refresh + 512);
    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_mask_slow_plane");
  end
endmodule
