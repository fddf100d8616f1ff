// One endpoint hears nothing on one plane until it takes the plane down, with KA_TIMEOUT swept
// over a whole slot, so the restart meets every cycle between a slot decision and its load

module tb_spr_credit_restart_sweep;
  import rsf_tb_pkg::*;

  localparam int VICTIM = 0;
  localparam int PLANE = 2;

  // With +trace_masks, the victim's plane state and the peers' view of the plane in the victim's
  // receive mask are printed as they change
  initial
    if (tb_top.h.selected("spr_credit_restart_sweep") && $test$plusargs("trace_masks")) begin
      bit [3:0] state;
      bit [3:0] state_now;
      state = '1;
      forever begin
        @(posedge tb_top.h.clk);
        state_now[0] = tb_top.h.g_ep[VICTIM].u_dut.spr_plane_up[PLANE];
        state_now[1] = tb_top.h.g_ep[1].u_dut.u_spr.peer_rx_mask[RSF_NUM_PLANES*VICTIM+PLANE];
        state_now[2] = tb_top.h.g_ep[2].u_dut.u_spr.peer_rx_mask[RSF_NUM_PLANES*VICTIM+PLANE];
        state_now[3] = tb_top.h.g_ep[3].u_dut.u_spr.peer_rx_mask[RSF_NUM_PLANES*VICTIM+PLANE];
        if (state_now != state)
          $display("masks %0d: plane %0d up at ep%0d %0d, in its mask at ep3 to ep1 %b",
                   tb_top.h.cycle, PLANE, VICTIM, state_now[0], state_now[3:1]);
        state = state_now;
      end
    end

  initial
    if (tb_top.h.selected("spr_credit_restart_sweep")) begin
      longint kill_time;
      int ka_timeout;
      bit [31:0] value;

      tb_top.h.wait_cycles(1);
      tb_top.h.cfg.watchdog_cycles = 900_000;
      ka_timeout = tb_top.h.cfg.ka_timeout;
      tb_top.h.bring_up();
      for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.write_reg(e, RSF_REG_INT_STATUS, '1);
      fork
        tb_top.h.keep_loaded(16'hF, 6, 4'hF);
      join_none
      tb_top.h.wait_cycles(3_000);

      for (int offset = 0; offset < RSF_SLOT_CYCLES; offset++) begin
        tb_top.h.write_reg(VICTIM, RSF_REG_KA_TIMEOUT, 32'(ka_timeout + offset));
        tb_top.h.wait_cycles(500 + 37 * offset);

        // only the direction to the victim dies, so it still sends on the plane
        tb_top.h.plane[PLANE].kill_link(VICTIM, 1);
        kill_time = tb_top.h.cycle;
        do begin
          tb_top.h.wait_cycles(16);
          tb_top.h.read_reg(VICTIM, RSF_REG_STATUS, value);
        end while (value[RSF_STATUS_PLANE_UP_LO+PLANE] &&
                   tb_top.h.cycle - kill_time < 2 * (ka_timeout + offset));
        if (value[RSF_STATUS_PLANE_UP_LO+PLANE])
          tb_top.h.sb.error($sformatf(
                            "ep%0d: plane %0d still up %0d cycles after its input died",
                            VICTIM,
                            PLANE,
                            tb_top.h.cycle - kill_time
                            ));
        $display("KA_TIMEOUT %0d: plane %0d down on ep%0d %0d cycles after the kill",
                 ka_timeout + offset, PLANE, VICTIM, tb_top.h.cycle - kill_time);
        tb_top.h.wait_cycles(200);

        // The link comes back long before the new receive mask has reached every peer, so
        // credit cells still go out on the plane while the victim holds it down, and its
        // windows may skip them before they arrive
        tb_top.h.plane[PLANE].revive_link(VICTIM);
        tb_top.h.plane[PLANE].held_down[VICTIM] = 1;
        tb_top.h.wait_planes(VICTIM, 4'hF, 20_000);
        tb_top.h.plane[PLANE].held_down[VICTIM] = 0;
      end
      $display("%0d credit cells sent toward ep%0d on plane %0d while it was held down",
               tb_top.h.plane[PLANE].unsure_cells, VICTIM, PLANE);

      tb_top.h.load_on = 0;
      tb_top.h.wait_quiescent(300_000, 2 * tb_top.h.cfg.refresh + 512);
      tb_top.h.final_checks(1, 0);
      tb_top.h.finish("spr_credit_restart_sweep");
    end
endmodule
