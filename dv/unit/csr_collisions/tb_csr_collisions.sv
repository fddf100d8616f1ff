// rsf_csr with an APB access and another request on the same register in neighbouring cycles
module tb_csr_collisions;

  `include "rsf_regs.vh"
  `include "rsf_drop.vh"
  `include "csr_dut.svh"

  // offsets of the event from the access cycle, the first one far enough to be plainly earlier
  localparam int EARLY = -6;
  localparam int NUM_OFFSETS = 8;
  localparam int NUM_COUNTERS = 46;

  typedef enum int {
    NONE,
    COUNTER,
    INTERRUPT,
    BOUNDARY
  } kind_t;

  int offsets[NUM_OFFSETS] = '{EARLY, -3, -2, -1, 0, 1, 2, 3};
  bit access_ready;
  bit arm_in_access;
  int trials = 0;

  function automatic logic [15:0] counter_addr(int i);
    if (i < 32) return 16'h100 + 16'(4 * i);
    if (i < 36) return 16'h200 + 16'(4 * (i - 32));
    if (i < 40) return 16'h210 + 16'(4 * (i - 36));
    return 16'h220 + 16'(4 * (i - 40));
  endfunction

  function automatic string counter_name(int i);
    if (i < 32) return $sformatf("DROP[%0d]", i);
    if (i < 36) return $sformatf("TX_CELLS[%0d]", i - 32);
    if (i < 40) return $sformatf("RX_CELLS[%0d]", i - 36);
    case (i)
      40: return "TX_CTRL";
      41: return "RX_CTRL";
      42: return "ECC_CORR";
      43: return "RESYNC_CNT";
      44: return "PKTS_IN";
      default: return "PKTS_OUT";
    endcase
  endfunction

  // The input of a counter or an interrupt bit as it stands t cycles from the
  // access, for an event in the cycle at the offset. Plane and fault sources
  // are levels whose edge is the event.
  task automatic drive(kind_t kind, int index, int t, int offset);
    bit now = t == offset;
    case (kind)
      COUNTER:
      if (index < 32) drop_evt[index] = now;
      else if (index < 36) spr_tx_cell_evt[index-32] = now;
      else if (index < 40) spr_rx_cell_evt[index-36] = now;
      else
        case (index)
          40: spr_tx_ctl_evt = now;
          41: spr_rx_ctl_evt = now;
          42: ecc_corr_evt = now;
          43: crd_resync_evt = now;
          44: ing_pkt_in_evt = now;
          default: rsm_pkt_out_evt = now;
        endcase
      INTERRUPT:
      case (index)
        RSF_INT_DROP: drop_evt[2] = now;
        RSF_INT_ECC_CORR: ecc_corr_evt = now;
        RSF_INT_LINK_CRC: drop_evt[RSF_DROP_RX_CTL_CRC] = now;
        RSF_INT_PLANE_DOWN: spr_plane_up[0] = t < offset;
        RSF_INT_PLANE_UP: spr_plane_up[1] = t >= offset;
        RSF_INT_PULSE_OFFGRID: cal_pulse_offgrid = now;
        RSF_INT_PULSE_MISSING: cal_pulse_missing = now;
        RSF_INT_LOCKED: cal_tb_loaded = now;
        RSF_INT_CAL_SWAPPED: cal_swapped = now;
        RSF_INT_PEER_RESTART: crd_peer_restart_evt = now;
        default: sm_fault = t >= offset;
      endcase
      BOUNDARY: cal_sf_start = now;
      default: ;
    endcase
  endtask

  // one APB access, with the event in the cycle offset from its access cycle
  task automatic access_with(bit write, logic [15:0] addr, logic [31:0] data, kind_t kind, int index,
                             int offset);
    for (int t = -8; t <= 5; t++) begin
      @(negedge clk);
      drive(kind, index, t, offset);
      if (t == -1) begin
        psel = 1'b1;
        penable = 1'b0;
        pwrite = write;
        paddr = addr;
        pwdata = data;
        pstrb = write ? 4'hF : 4'h0;
      end
      if (t == 0) begin
        penable = 1'b1;
        @(posedge clk);
        access_ready = pready;
        read_data = prdata;
        read_error = pslverr;
        arm_in_access = csr_cal_swap_arm;
        if (!access_ready) fail($sformatf("access to %04x not completed in its access cycle", addr));
      end
      if (t == 1) begin
        psel = 1'b0;
        penable = 1'b0;
      end
    end
    drive(kind, index, 100, 99);
    if (kind == INTERRUPT && (index == RSF_INT_PLANE_UP || index == RSF_INT_FAULT)) begin
      @(negedge clk);
      spr_plane_up[1] = 1'b0;
      sm_fault = 1'b0;
    end
    repeat (4) @(negedge clk);
    trials++;
  endtask

  task automatic write_reg(logic [15:0] addr, logic [31:0] data);
    transfer(1'b1, addr, data, 4'hF);
    if (read_error !== 1'b0) fail($sformatf("write %h to %04x refused", data, addr));
  endtask

  task automatic read_into(logic [15:0] addr, output logic [31:0] value);
    transfer(1'b0, addr, '0, 4'h0);
    if (read_error !== 1'b0) fail($sformatf("read of %04x gave pslverr", addr));
    value = read_data;
  endtask

  // The event taken on top of the written value once it falls in the access
  // cycle or later, lost under the write when it is plainly earlier, and
  // never taken back once a nearer offset has kept it.
  task automatic judge(string what, int offset, bit kept, ref bit kept_before);
    if (offset >= 0 && !kept) fail($sformatf("%s: event %0d cycles after the access was lost", what, offset));
    if (offset == EARLY && kept) fail($sformatf("%s: event %0d cycles before the access survived it", what, -offset));
    if (kept_before && !kept) fail($sformatf("%s: event at offset %0d lost, an earlier one was kept", what, offset));
    kept_before |= kept;
  endtask

  initial begin
    logic [31:0] value;
    logic [31:0] written;
    logic [31:0] status;
    logic [31:0] delay_shadow;
    logic [31:0] delay_active;
    bit kept_before;
    bit refused;

    reset_inputs();
    cal_rd_ready = 1'b0;
    cal_rd_data = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    // APB write to a counter and a counted event
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      kept_before = 0;
      foreach (offsets[k]) begin
        // The value a write leaves in a counter is checked by csr_map, so
        // zero here keeps this test to the order of the two requests.
        written = 32'h0;
        access_with(1'b1, counter_addr(i), written, COUNTER, i, offsets[k]);
        if (read_error !== 1'b0) fail($sformatf("write to %s refused", counter_name(i)));
        read_into(counter_addr(i), value);
        if (value != written && value != written + 1)
          fail($sformatf("%s reads %h after writing %h with one event", counter_name(i), value, written));
        judge($sformatf("%s write", counter_name(i)), offsets[k], value == written + 1, kept_before);
        if (i == 0) $display("DROP[0] written with an event at offset %0d: event kept %0d", offsets[k], value == written + 1);
      end
    end

    // A read never takes a count away.
    for (int i = 0; i < NUM_COUNTERS; i++)
      for (int offset = -1; offset <= 1; offset++) begin
        read_into(counter_addr(i), written);
        access_with(1'b0, counter_addr(i), '0, COUNTER, i, offset);
        if (read_data != written && read_data != written + 1)
          fail($sformatf("%s read %h around an event, held %h", counter_name(i), read_data, written));
        read_into(counter_addr(i), value);
        if (value != written + 1)
          fail($sformatf("%s reads %h after a read next to an event, expected %h", counter_name(i), value,
                         written + 1));
      end

    // INT_STATUS write-1-to-clear and a new event on that bit
    for (int b = 0; b < RSF_INT_W; b++) begin
      // LOCKED does not follow cal_tb_loaded, which csr_map reports
      if (b == RSF_INT_LOCKED) continue;
      kept_before = 0;
      foreach (offsets[k]) begin
        // set the bit a while before, with the source back at rest
        access_with(1'b0, 16'h0A0, '0, INTERRUPT, b, -5);
        read_into(16'h0A0, status);
        if (!status[b]) fail($sformatf("interrupt bit %0d not set by its source", b));
        access_with(1'b1, 16'h0A0, 32'h1 << b, INTERRUPT, b, offsets[k]);
        if (read_error !== 1'b0) fail("INT_STATUS write refused");
        read_into(16'h0A0, status);
        judge($sformatf("interrupt bit %0d clear", b), offsets[k], status[b], kept_before);
        if (b == 0) $display("DROP bit cleared with an event at offset %0d: bit kept %0d", offsets[k], status[b]);
      end
    end

    // COMMIT write and a superframe boundary
    for (int k = 1; k < NUM_OFFSETS; k++) begin
      delay_shadow = 32'd300 + 32'(100 * k);
      read_into(16'h03C, delay_active);
      write_reg(16'h02C, delay_shadow);
      access_with(1'b1, 16'h010, 32'h1, BOUNDARY, 0, offsets[k]);
      read_into(16'h00C, status);
      read_into(16'h03C, value);
      if (offsets[k] >= 1) begin
        if (value != delay_shadow || status[RSF_STATUS_COMMIT_PEND])
          fail($sformatf("commit with the boundary %0d cycles later: ACT_DELAY %0d, pending %b", offsets[k],
                         value, status[RSF_STATUS_COMMIT_PEND]));
      end else if (value != delay_active || !status[RSF_STATUS_COMMIT_PEND])
        fail($sformatf("commit with the boundary at offset %0d applied at once: ACT_DELAY %0d, pending %b",
                       offsets[k], value, status[RSF_STATUS_COMMIT_PEND]));
      access_with(1'b0, 16'h00C, '0, BOUNDARY, 0, 3);
      read_into(16'h00C, status);
      read_into(16'h03C, value);
      if (value != delay_shadow || status[RSF_STATUS_COMMIT_PEND])
        fail($sformatf("commit not applied at the boundary after offset %0d: ACT_DELAY %0d, pending %b",
                       offsets[k], value, status[RSF_STATUS_COMMIT_PEND]));
    end

    // A shadow write in the boundary cycle with no commit pending changes only the shadow.
    for (int offset = -1; offset <= 1; offset++) begin
      read_into(16'h03C, delay_active);
      written = 32'd2000 + 32'(offset + 1);
      access_with(1'b1, 16'h02C, written, BOUNDARY, 0, offset);
      if (read_error !== 1'b0) fail($sformatf("shadow write at boundary offset %0d refused", offset));
      read_into(16'h02C, value);
      if (value != written) fail($sformatf("DELAY reads %0d after writing %0d at a boundary", value, written));
      read_into(16'h03C, value);
      if (value != delay_active)
        fail($sformatf("ACT_DELAY moved to %0d at a boundary with no commit", value));
    end

    // A shadow write near the boundary that applies a commit is refused while
    // the commit is pending, plainly before it, and taken plainly after. In
    // between the order is not given, but the outcome must hang together.
    for (int offset = -3; offset <= 2; offset++) begin
      delay_shadow = 32'd700 + 32'(offset + 3);
      written = 32'd3000 + 32'(offset + 3);
      write_reg(16'h02C, delay_shadow);
      write_reg(16'h010, 32'h1);
      access_with(1'b1, 16'h02C, written, BOUNDARY, 0, offset);
      refused = read_error;
      if (offset <= -2 && refused)
        fail($sformatf("shadow write %0d cycles after the boundary refused", -offset));
      if (offset >= 1 && !refused)
        fail($sformatf("shadow write %0d cycles before the boundary taken with a commit pending", offset));
      read_into(16'h02C, value);
      if (value != (refused ? delay_shadow : written))
        fail($sformatf("DELAY reads %0d after a write at boundary offset %0d with pslverr %b", value, offset,
                       refused));
      read_into(16'h03C, delay_active);
      if (delay_active != delay_shadow && !(offset >= -1 && offset <= 0 && value == written
                                             && delay_active == written))
        fail($sformatf("ACT_DELAY %0d after a shadow write at boundary offset %0d, committed %0d", delay_active,
                       offset, delay_shadow));
      read_into(16'h00C, status);
      if (status[RSF_STATUS_COMMIT_PEND]) fail($sformatf("commit still pending after boundary offset %0d", offset));
    end

    // CAL_CTRL.ARM written in the boundary cycle is not seen at that boundary.
    access_with(1'b1, 16'h094, 32'h1, BOUNDARY, 0, 0);
    if (arm_in_access !== 1'b0) fail("swap arm already up in the boundary cycle of its write");
    if (csr_cal_swap_arm !== 1'b1) fail("swap arm not up after the write");
    access_with(1'b0, 16'h094, '0, INTERRUPT, RSF_INT_CAL_SWAPPED, 0);
    if (csr_cal_swap_arm !== 1'b0) fail("swap arm still up after the swap");

    $display("%0d trials", trials);
    if (csr_chk !== 7'b0) fail($sformatf("checker flags %b", csr_chk));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #20_000_000;
    $fatal(1, "watchdog timeout");
  end

endmodule
