// The active plane mask drops to two planes under traffic and then returns to four, with nothing lost

module tb_top_two_planes;
  import rsf_tb_pkg::*;

  localparam bit [3:0] NARROW = 4'h3;
  localparam int SETTLE = 256;

  initial if (tb_top.h.selected("top_two_planes")) begin
    longint boundary;
    longint cells_at[TB_NUM_PLANES];

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 800_000;
    tb_top.h.bring_up();
    for (int e = 0; e < TB_NUM_EP; e++)
    tb_top.h.queue_random(e, 200, RSF_MIN_PKT_BYTES, 1500, 16'hF, 4'hF);
    tb_top.h.wait_cycles(2_000);

    // Two planes: after the boundary no data cell may enter a masked plane
    tb_top.h.commit_all(16'hF, RSF_REG_PLANE_MASK, NARROW, RSF_REG_ACT_PLANE_MASK, boundary);
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.wait_planes(e, NARROW, 2_000);
    while (tb_top.h.cycle < boundary + SETTLE) tb_top.h.wait_cycles(1);
    for (int p = 0; p < TB_NUM_PLANES; p++) cells_at[p] = tb_top.h.plane[p].data_in_cells;
    for (int e = 0; e < TB_NUM_EP; e++)
    tb_top.h.queue_random(e, 60, RSF_MIN_PKT_BYTES, 1500, 16'hF, 4'hF);
    tb_top.h.wait_cycles(6_000);
    for (int p = 0; p < TB_NUM_PLANES; p++) begin
      automatic longint moved = tb_top.h.plane[p].data_in_cells - cells_at[p];
      $display("plane %0d carried %0d data cells on two planes", p, moved);
      if (NARROW[p] && moved == 0) tb_top.h.sb.error($sformatf("active plane %0d carried no data", p));
      if (!NARROW[p] && moved != 0)
        tb_top.h.sb.error($sformatf("masked plane %0d carried %0d data cells", p, moved));
    end

    // Back to four planes
    tb_top.h.commit_all(16'hF, RSF_REG_PLANE_MASK, 4'hF, RSF_REG_ACT_PLANE_MASK, boundary);
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.wait_planes(e, 4'hF, 2_000);
    for (int p = 0; p < TB_NUM_PLANES; p++) cells_at[p] = tb_top.h.plane[p].data_in_cells;
    for (int e = 0; e < TB_NUM_EP; e++)
    tb_top.h.queue_random(e, 60, RSF_MIN_PKT_BYTES, 1500, 16'hF, 4'hF);
    tb_top.h.wait_cycles(6_000);
    for (int p = 0; p < TB_NUM_PLANES; p++)
    if (tb_top.h.plane[p].data_in_cells == cells_at[p])
      tb_top.h.sb.error($sformatf("plane %0d carried no data after the mask returned to four planes", p));

    tb_top.h.wait_quiescent(400_000, 2 * tb_top.h.cfg.refresh + 512);
    tb_top.h.final_checks(1, 1);
    tb_top.h.finish("top_two_planes");
  end
endmodule
