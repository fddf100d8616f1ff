// Reset of one endpoint under traffic, with an APB and an AXI access in its first cycle out of reset

module tb_top_ep_reset;
  import rsf_tb_pkg::*;

  localparam int VICTIM = 2;
  localparam int RESET_CYCLES = 40;


  initial if (tb_top.h.selected("top_ep_reset")) begin
    longint release_cycle;
    bit [31:0] id;
    bit slverr;
    bit tvalid_first;
    bit tready_first;
    longint pulses;
    rsf_apb_req req;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 500_000;
    tb_top.h.bring_up();
    for (int e = 0; e < TB_NUM_EP; e++) begin
      tb_top.h.mon[e].ready_pct = 80;
      tb_top.h.queue_random(e, 60, RSF_MIN_PKT_BYTES, 1500, 16'hF, 4'hF);
    end
    tb_top.h.wait_cycles(4_000);

    // Reset in mid-traffic
    release_cycle = tb_top.h.cycle + RESET_CYCLES;
    tb_top.h.resets.release_at[VICTIM] = release_cycle;
    tb_top.h.wait_cycles(2);
    if (tb_top.h.rst_n[VICTIM] !== 1'b0) tb_top.h.sb.error("the endpoint did not enter reset");
    $display("ep%0d held in reset until cycle %0d, %0d packets outstanding", VICTIM, release_cycle,
             tb_top.h.model.outstanding());

    // A beat must be waiting when the reset ends
    tb_top.h.drv[VICTIM].gap_pct = 0;
    tb_top.h.queue_random(VICTIM, 4, RSF_MIN_PKT_BYTES, 1500, 16'hF, 4'hF);

    fork
      begin
        req = new;
        req.addr = RSF_REG_ID;
        tb_top.h.apb[VICTIM].queue.push_back(req);
        while (!req.done) tb_top.h.wait_cycles(1);
        if (req.start_time != release_cycle)
          tb_top.h.sb.error(
              $sformatf(
              "APB access started at cycle %0d, reset ended at %0d", req.start_time, release_cycle
              ));
        if (req.aborted || req.slverr || req.rdata != RSF_ID_VALUE)
          tb_top.h.sb.error($sformatf(
                     "first APB read after reset returned %08x (pslverr %0d)", req.rdata, req.slverr
                     ));
        else
          $display(
              "APB read in the first cycle after reset took %0d cycles",
              req.end_time - req.start_time
          );
      end
      begin
        while (tb_top.h.cycle <= release_cycle) tb_top.h.wait_cycles(1);
        @(negedge tb_top.h.clk);
        tvalid_first = tb_top.h.s_axis_tvalid[VICTIM];
        tready_first = tb_top.h.s_axis_tready[VICTIM];
      end
    join
    if (!tvalid_first) tb_top.h.sb.error("no AXI beat offered in the first cycle after reset");
    if (tready_first) tb_top.h.sb.error("s_axis_tready high while the endpoint is still disabled");

    // Bring the endpoint back; its peers must resynchronize on their own
    tb_top.h.configure(VICTIM, tb_top.h.cfg.plane_mask);
    pulses = tb_top.h.pulse.count;
    while (tb_top.h.pulse.count == pulses) tb_top.h.wait_cycles(1);
    tb_top.h.wait_cycles(8);
    tb_top.h.enable(VICTIM);
    tb_top.h.wait_planes(VICTIM, tb_top.h.cfg.plane_mask, 20_000);

    tb_top.h.wait_quiescent(400_000, 2 * tb_top.h.cfg.refresh + 512);
    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_ep_reset");
  end
endmodule
