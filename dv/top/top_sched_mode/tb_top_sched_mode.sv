// Class 1 goes from guaranteed credit to scheduled and back with traffic queued at both ends

module tb_top_sched_mode;
  import rsf_tb_pkg::*;

  localparam int CLASS_ID = 1;
  localparam bit [7:0] CREDIT_MODES = 8'b00_00_01_01;
  localparam bit [7:0] SCHED_MODES = 8'b00_00_10_01;


  task automatic wait_modes(bit [7:0] value);
    bit [31:0] data;
    do begin
      tb_top.h.wait_cycles(64);
      tb_top.h.read_reg(0, RSF_REG_ACT_CLASS_MODE, data);
    end while (data != value);
    $display("ACT_CLASS_MODE %02x from cycle %0d", value, tb_top.h.cycle);
  endtask

  // The destinations' hosts take one beat in four until the change to scheduled, so credit cells
  // of class 1 wait in the resequencing memory when scheduled cells of the class could start
  initial if (tb_top.h.selected("top_sched_mode")) begin
    longint stop;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 600_000;
    tb_top.env.modes = CREDIT_MODES;
    tb_top.env.skew_planes(40);
    for (int e = 0; e < TB_NUM_EP; e++)
    for (int p = 0; p < TB_NUM_PLANES; p++)
    for (int s = 0; s < RSF_SLOTS; s += 4)
    tb_top.env.wanted[e].entry[p][s] = tb_top.env.entry(e ^ 1, CLASS_ID);
    tb_top.env.setup();

    stop = tb_top.h.cycle + 6 * RSF_SF_CYCLES;
    for (int e = 0; e < TB_NUM_EP; e++) begin
      automatic int ep = e;
      fork
        tb_top.env.feed(ep, stop, 16'h1 << (ep ^ 1), RSF_MIN_PKT_BYTES, 1500, 16'h1 << (ep ^ 1),
                        50, 60, 3, CLASS_ID);
      join_none
    end

    // To scheduled
    tb_top.h.wait_cycles(RSF_SF_CYCLES / 2);
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.mon[e].ready_pct = 25;
    tb_top.env.commit_modes(SCHED_MODES);
    wait_modes(SCHED_MODES);
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.mon[e].ready_pct = 100;
    tb_top.h.wait_cycles(RSF_SF_CYCLES);

    // And back to credit, with the hosts at full rate because a scheduled cell held off by the
    // host would leave its packet open
    tb_top.env.commit_modes(CREDIT_MODES);
    wait_modes(CREDIT_MODES);
    wait fork;
    tb_top.env.drain();

    begin
      automatic int credit = 0;
      automatic int sched = 0;
      foreach (tb_top.h.model.packet_kind[key])
      if ((key >> 32) % RSF_NUM_CLASSES == CLASS_ID) begin
        if (tb_top.h.model.packet_kind[key] == RSF_KIND_SCHED) sched++;
        else credit++;
      end
      $display("class %0d packets: %0d sent as credit cells, %0d as scheduled cells", CLASS_ID,
               credit, sched);
      if (credit == 0 || sched == 0) tb_top.h.sb.error("class 1 did not run in both modes");
    end
    tb_top.env.close("top_sched_mode", 0, 100);
  end
endmodule
