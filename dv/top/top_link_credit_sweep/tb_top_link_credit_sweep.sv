// One plane delivers nothing to an endpoint until it goes down, with KA_TIMEOUT swept across a
// slot, while a pin model of the transmitter's link credit count watches every cell start

module tb_top_link_credit_sweep;
  import rsf_tb_pkg::*;

  localparam int VICTIM = 2;
  localparam int PLANE = 1;
  localparam int NUM_TIMEOUTS = 18;
  localparam int TIMEOUT_BASE = 1_024;
  localparam int DOWN_SLACK = 2;
  localparam int AFTER_DOWN = 400;
  localparam int UP_CYCLES = 2_000;
  localparam int QUEUE_DEPTH = 6;
  localparam int MAX_REPORTS = 5;
  localparam bit [15:0] ALL_EP = 16'hF;
  localparam bit [3:0] ALL_CLASSES = 4'hF;

  // The plane is taken down when the receive side has been silent for KA_TIMEOUT cycles. The pin
  // model cannot see that cycle exactly, so one copy clears early and one late, and a start is
  // wrong only when both copies hold no credit. Beats are counted from reset, because cells can
  // run back to back for thousands of cycles and a count begun in mid-cell finds starts that are
  // not there.
  bit watching;
  int ka_timeout = RSF_DEF_KA_TIMEOUT;
  longint last_rx = 0;
  int early_count;
  int late_count;
  int beat;
  int bad_starts;
  longint starts;
  longint downs_seen;

  always @(posedge tb_top.h.clk) begin
    automatic bit valid = tb_top.h.pl_tx_valid[VICTIM][PLANE] === 1'b1;
    automatic bit start = valid && beat == 0;

    if (valid) beat = (beat + 1) % RSF_CELL_BEATS;
    else beat = 0;

    if (watching) begin
      automatic bit credit = tb_top.h.pl_tx_credit[VICTIM][PLANE] === 1'b1;
      automatic longint silent;
      if (tb_top.h.pl_rx_valid[VICTIM][PLANE] === 1'b1) last_rx = tb_top.h.cycle;
      silent = tb_top.h.cycle - last_rx;

      if (silent == ka_timeout - DOWN_SLACK) early_count = 0;
      if (credit && early_count < RSF_RX_BUF_CELLS) early_count++;
      if (credit && late_count < RSF_RX_BUF_CELLS) late_count++;
      if (silent == ka_timeout + DOWN_SLACK) begin
        late_count = 0;
        downs_seen++;
      end

      if (start) begin
        starts++;
        if (early_count == 0 && late_count == 0) begin
          bad_starts++;
          if (bad_starts <= MAX_REPORTS)
            tb_top.h.sb.error($sformatf(
                              "ep%0d: cell started on plane %0d in cycle %0d without a link credit (receive side silent for %0d cycles, KA_TIMEOUT %0d)",
                              VICTIM, PLANE, tb_top.h.cycle, silent, ka_timeout));
        end
        if (early_count > 0) early_count--;
        if (late_count > 0) late_count--;
      end
    end
  end

  task automatic wait_down(longint limit);
    bit [31:0] status;
    longint start = tb_top.h.cycle;
    do begin
      tb_top.h.wait_cycles(16);
      tb_top.h.read_reg(VICTIM, RSF_REG_STATUS, status);
    end while (status[RSF_STATUS_PLANE_UP_LO+PLANE] && tb_top.h.cycle - start < limit);
    if (status[RSF_STATUS_PLANE_UP_LO+PLANE])
      tb_top.h.sb.error($sformatf("ep%0d: plane %0d still up %0d cycles after it went silent", VICTIM,
                                  PLANE, tb_top.h.cycle - start));
  endtask

  initial if (tb_top.h.selected("top_link_credit_sweep")) begin
    longint data_before;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 800_000;
    tb_top.h.bring_up();
    fork
      tb_top.h.keep_loaded(ALL_EP, QUEUE_DEPTH, ALL_CLASSES);
    join_none
    tb_top.h.wait_cycles(2_000);
    early_count = RSF_RX_BUF_CELLS;
    late_count = RSF_RX_BUF_CELLS;
    last_rx = tb_top.h.cycle;
    watching = 1;

    for (int n = 0; n < NUM_TIMEOUTS; n++) begin
      ka_timeout = TIMEOUT_BASE + n;
      tb_top.h.write_reg(VICTIM, RSF_REG_KA_TIMEOUT, ka_timeout);
      tb_top.h.wait_cycles($urandom_range(RSF_SLOT_CYCLES * 8, 200));

      // Nothing reaches the victim on the plane, but its own cells still get link credits
      data_before = tb_top.h.plane[PLANE].data_in_cells;
      tb_top.h.plane[PLANE].out_mute[VICTIM] = 1;
      wait_down(2 * ka_timeout);
      tb_top.h.wait_cycles(AFTER_DOWN);
      tb_top.h.plane[PLANE].out_mute[VICTIM] = 0;
      $display("KA_TIMEOUT %0d: plane %0d down at ep%0d by cycle %0d, %0d data cells entered it meanwhile",
               ka_timeout, PLANE, VICTIM, tb_top.h.cycle - AFTER_DOWN,
               tb_top.h.plane[PLANE].data_in_cells - data_before);
      tb_top.h.wait_planes(VICTIM, 4'hF, 20_000);
      tb_top.h.wait_cycles(UP_CYCLES);
    end
    watching = 0;
    $display("%0d cell starts on plane %0d watched, %0d downs, %0d without credit", starts, PLANE,
             downs_seen, bad_starts);
    if (downs_seen != NUM_TIMEOUTS)
      tb_top.h.sb.error($sformatf("the pin model saw %0d silences of KA_TIMEOUT, %0d were made",
                                  downs_seen, NUM_TIMEOUTS));

    tb_top.h.load_on = 0;
    tb_top.h.wait_quiescent(300_000, 2 * tb_top.h.cfg.refresh + 512);
    tb_top.h.final_checks(1, 0);
    tb_top.h.finish("top_link_credit_sweep");
  end
endmodule
