// rsf_csr register map: offsets, reset values, access types, field widths and the holes between them
module tb_csr_map;

  `include "rsf_regs.vh"
  `include "rsf_drop.vh"
  `include "csr_dut.svh"

  typedef enum int {
    RW,
    RO,
    WO,
    W1C
  } access_t;

  typedef struct {
    string       name;
    logic [15:0] addr;
    logic [15:0] rtl_addr;
    access_t     access;
    logic [31:0] reset;
    logic [31:0] mask;
  } reg_t;

  localparam int CAL_WAIT_MAX = 32;
  localparam int CAL_LATENCY = 3;

  reg_t        regs[$];
  logic [31:0] model[int];
  int          index_of[int];
  logic [31:0] cal_mem[4096];
  int          cal_wait = 0;
  bit          cal_seen = 0;
  logic [11:0] cal_addr_seen;
  logic [ 7:0] cal_data_seen;
  int          checked = 0;
  bit          commit_pending = 0;
  logic [15:0] time_latched = '0;
  int          holes = 0;
  int          cal_entries[5] = '{0, 1023, 1024 + 511, 2048, 4095};
  logic [15:0] unaligned[8] = '{16'h0001, 16'h0042, 16'h0087, 16'h00A2, 16'h0231, 16'h4001, 16'h4002, 16'h7FFF};

  // calendar behind the register block, stores bits 6:0 and answers with parity in bit 7
  always @(posedge clk) begin
    cal_rd_ready <= 1'b0;
    if ((csr_cal_wr_valid || csr_cal_rd_valid) && !cal_rd_ready) begin
      cal_seen <= 1'b1;
      cal_addr_seen <= csr_cal_addr;
      cal_wait <= cal_wait + 1;
      if (cal_wait == CAL_LATENCY - 1) begin
        cal_wait <= 0;
        cal_rd_ready <= 1'b1;
        if (csr_cal_wr_valid) begin
          cal_mem[csr_cal_addr] <= {1'b0, csr_cal_wr_data[6:0]};
          cal_data_seen <= csr_cal_wr_data;
        end
        cal_rd_data <= {^cal_mem[csr_cal_addr][6:0], cal_mem[csr_cal_addr][6:0]};
      end
    end
  end

  function automatic void add(string name, logic [15:0] addr, logic [15:0] rtl_addr, access_t access,
                              logic [31:0] reset, logic [31:0] mask);
    reg_t r;
    r.name = name;
    r.addr = addr;
    r.rtl_addr = rtl_addr;
    r.access = access;
    r.reset = reset;
    r.mask = mask;
    index_of[int'(addr)] = regs.size();
    regs.push_back(r);
    model[int'(addr)] = reset;
  endfunction

  // The map of the interface specification, each offset beside its name in rsf_regs.vh
  function automatic void build_map();
    add("ID", 16'h000, RSF_REG_ID, RO, 32'h5253_4601, 32'hFFFF_FFFF);
    add("CTRL", 16'h004, RSF_REG_CTRL, RW, 32'h0000_0002, 32'h3);
    add("EP_ID", 16'h008, RSF_REG_EP_ID, RW, 32'h0, 32'hF);
    add("STATUS", 16'h00C, RSF_REG_STATUS, RO, 32'h2, 32'hFFF);
    add("COMMIT", 16'h010, RSF_REG_COMMIT, WO, 32'h0, 32'h1);
    add("PLANE_MASK", 16'h020, RSF_REG_PLANE_MASK, RW, 32'hF, 32'hF);
    add("EP_COUNT", 16'h024, RSF_REG_EP_COUNT, RW, 32'd16, 32'h1F);
    add("CLASS_MODE", 16'h028, RSF_REG_CLASS_MODE, RW, 32'h05, 32'hFF);
    add("DELAY", 16'h02C, RSF_REG_DELAY, RW, 32'd1024, 32'h1FFF);
    add("ACT_PLANE_MASK", 16'h030, RSF_REG_ACT_PLANE_MASK, RO, 32'hF, 32'hF);
    add("ACT_EP_COUNT", 16'h034, RSF_REG_ACT_EP_COUNT, RO, 32'd16, 32'h1F);
    add("ACT_CLASS_MODE", 16'h038, RSF_REG_ACT_CLASS_MODE, RO, 32'h05, 32'hFF);
    add("ACT_DELAY", 16'h03C, RSF_REG_ACT_DELAY, RO, 32'd1024, 32'h1FFF);
    add("PEER_EN", 16'h040, RSF_REG_PEER_EN, RW, 32'hFFFF, 32'hFFFF);
    add("KA_PERIOD", 16'h044, RSF_REG_KA_PERIOD, RW, 32'd256, 32'hFFFF);
    add("KA_TIMEOUT", 16'h048, RSF_REG_KA_TIMEOUT, RW, 32'd1024, 32'hFFFF);
    add("REFRESH", 16'h04C, RSF_REG_REFRESH, RW, 32'd2048, 32'hFFFF);
    add("QUIET", 16'h050, RSF_REG_QUIET, RW, 32'd1024, 32'hFFFF);
    add("GAP_TIMEOUT", 16'h054, RSF_REG_GAP_TIMEOUT, RW, 32'd10240, 32'hFFFF);
    add("SCHED_TIMEOUT", 16'h058, RSF_REG_SCHED_TIMEOUT, RW, 32'd4096, 32'hFFFF);
    add("SCHED_PART", 16'h05C, RSF_REG_SCHED_PART, RW, 32'd128, 32'h1FF);
    add("QUANTUM", 16'h060, RSF_REG_QUANTUM, RW, 32'h0808_1010, 32'hFFFF_FFFF);
    add("DRAIN_RATE", 16'h064, RSF_REG_DRAIN_RATE, RW, 32'd256, 32'hFFFF);
    add("VOQ_CAP", 16'h068, RSF_REG_VOQ_CAP, RW, 32'd256, 32'hFFF);
    add("TV_PERIOD", 16'h06C, RSF_REG_TV_PERIOD, RW, 32'd1024, 32'hFFFF);
    add("TB_LOAD_LO", 16'h080, RSF_REG_TB_LOAD_LO, RW, 32'h0, 32'hFFFF_FFFF);
    add("TB_LOAD_HI", 16'h084, RSF_REG_TB_LOAD_HI, RW, 32'h0, 32'hFFFF);
    add("TB_CTRL", 16'h088, RSF_REG_TB_CTRL, RW, 32'h0, 32'h1);
    add("TB_NOW_LO", 16'h08C, RSF_REG_TB_NOW_LO, RO, 32'h0, 32'hFFFF_FFFF);
    add("TB_NOW_HI", 16'h090, RSF_REG_TB_NOW_HI, RO, 32'h0, 32'hFFFF);
    add("CAL_CTRL", 16'h094, RSF_REG_CAL_CTRL, RW, 32'h0, 32'h1);
    add("CAL_STATUS", 16'h098, RSF_REG_CAL_STATUS, RO, 32'h0, 32'h1);
    add("INT_STATUS", 16'h0A0, RSF_REG_INT_STATUS, W1C, 32'h0, 32'h7FF);
    add("INT_ENABLE", 16'h0A4, RSF_REG_INT_ENABLE, RW, 32'h0, 32'h7FF);
    add("FAULT_STATUS_LO", 16'h0A8, RSF_REG_FAULT_STATUS_LO, RO, 32'h0, 32'hFFFF_FFFF);
    add("FAULT_STATUS_HI", 16'h0AC, RSF_REG_FAULT_STATUS_HI, RO, 32'h0, 32'hFF_FFFF);
    for (int r = 0; r < 32; r++)
      add($sformatf("DROP[%0d]", r), 16'h100 + 16'(4 * r), RSF_REG_DROP_BASE + 16'(4 * r), RW, 32'h0,
          32'hFFFF_FFFF);
    for (int p = 0; p < 4; p++) begin
      add($sformatf("TX_CELLS[%0d]", p), 16'h200 + 16'(4 * p), RSF_REG_TX_CELLS_BASE + 16'(4 * p), RW,
          32'h0, 32'hFFFF_FFFF);
      add($sformatf("RX_CELLS[%0d]", p), 16'h210 + 16'(4 * p), RSF_REG_RX_CELLS_BASE + 16'(4 * p), RW,
          32'h0, 32'hFFFF_FFFF);
    end
    add("TX_CTRL", 16'h220, RSF_REG_TX_CTRL, RW, 32'h0, 32'hFFFF_FFFF);
    add("RX_CTRL", 16'h224, RSF_REG_RX_CTRL, RW, 32'h0, 32'hFFFF_FFFF);
    add("ECC_CORR", 16'h228, RSF_REG_ECC_CORR, RW, 32'h0, 32'hFFFF_FFFF);
    add("RESYNC_CNT", 16'h22C, RSF_REG_RESYNC_CNT, RW, 32'h0, 32'hFFFF_FFFF);
    add("PKTS_IN", 16'h230, RSF_REG_PKTS_IN, RW, 32'h0, 32'hFFFF_FFFF);
    add("PKTS_OUT", 16'h234, RSF_REG_PKTS_OUT, RW, 32'h0, 32'hFFFF_FFFF);
  endfunction

  // Offsets, reset values and field masks that the C header gives
  task automatic check_header();
    int fd;
    string line;
    string name;
    int unsigned value;
    int unsigned defines[string];
    fd = $fopen("sw/rsf_regs.h", "r");
    if (fd == 0) begin
      fail("cannot open sw/rsf_regs.h");
      return;
    end
    while ($fgets(line, fd)) if ($sscanf(line, "#define %s 0x%hu", name, value) == 2 ||
                                   $sscanf(line, "#define %s %du", name, value) == 2)
      defines[name] = value;
    $fclose(fd);
    foreach (regs[k]) begin
      string base = regs[k].name;
      string key;
      int cut = -1;
      for (int i = 0; i < base.len(); i++) if (base[i] == "[" && cut < 0) cut = i;
      if (cut >= 0) begin
        int element;
        void'($sscanf(base.substr(cut + 1, base.len() - 2), "%d", element));
        base = base.substr(0, cut - 1);
        if (element != 0) continue;
        key = {"RSF_REG_", base, "_BASE"};
      end else key = {"RSF_REG_", base};
      if (!defines.exists(key)) fail($sformatf("sw/rsf_regs.h has no %s", key));
      else if (defines[key] != int'(regs[k].addr))
        fail($sformatf("sw/rsf_regs.h gives %s as %h, the map %h", key, defines[key], regs[k].addr));
      key = {"RSF_DEF_", base};
      if (defines.exists(key) && defines[key] != regs[k].reset)
        fail($sformatf("sw/rsf_regs.h gives %s as %h, the map %h", key, defines[key], regs[k].reset));
      key = {"RSF_", base, "_MASK"};
      if (defines.exists(key) && defines[key] != regs[k].mask)
        fail($sformatf("sw/rsf_regs.h gives %s as %h, the map %h", key, defines[key], regs[k].mask));
    end
    if (!defines.exists("RSF_ID_VALUE") || defines["RSF_ID_VALUE"] != 32'h5253_4601)
      fail("sw/rsf_regs.h gives another ID value");
    if (!defines.exists("RSF_REG_CAL_BASE") || defines["RSF_REG_CAL_BASE"] != 32'h4000)
      fail("sw/rsf_regs.h gives another calendar base");
  endtask

  // value a configuration port should carry for a register, or -1 for none
  function automatic longint port_of(logic [15:0] addr);
    case (addr)
      16'h004: return longint'({csr_fail_silent, csr_enable});
      16'h008: return longint'(csr_ep_id);
      16'h040: return longint'(csr_peer_en);
      16'h044: return longint'(csr_ka_period);
      16'h048: return longint'(csr_ka_timeout);
      16'h04C: return longint'(csr_refresh);
      16'h050: return longint'(csr_quiet);
      16'h054: return longint'(csr_gap_timeout);
      16'h058: return longint'(csr_sched_timeout);
      16'h05C: return longint'(csr_sched_part);
      16'h060: return longint'(csr_quantum);
      16'h064: return longint'(csr_drain_rate);
      16'h068: return longint'(csr_voq_cap);
      16'h06C: return longint'(csr_tv_period);
      16'h080: return longint'(csr_tb_load[31:0]);
      16'h084: return longint'(csr_tb_load[47:32]);
      16'h088: return longint'(csr_tb_arm);
      16'h030: return longint'(csr_plane_mask);
      16'h034: return longint'(csr_ep_count);
      16'h038: return longint'(csr_class_mode);
      16'h03C: return longint'(csr_delay);
      default: return -1;
    endcase
  endfunction

  // STATUS follows its inputs, and TB_NOW_LO latches the top of the timebase for TB_NOW_HI
  task automatic read_check(logic [15:0] addr, string why);
    int k = index_of[int'(addr)];
    if (addr == 16'h00C)
      model[32'h0C] = {20'h0, spr_plane_active, spr_plane_up, commit_pending, sm_fault, crd_quiet, cal_locked};
    if (addr == 16'h08C) model[32'h8C] = cal_time[31:0];
    if (addr == 16'h090) model[32'h90] = {16'h0, time_latched};
    transfer(1'b0, addr, '0, 4'h0);
    if (addr == 16'h08C) time_latched = cal_time[47:32];
    checked++;
    if (read_error !== 1'b0) fail($sformatf("%s: read of %s gave pslverr", why, regs[k].name));
    if (wait_cycles != 0) fail($sformatf("%s: read of %s took %0d wait states", why, regs[k].name, wait_cycles));
    if (read_data !== model[int'(addr)])
      fail($sformatf("%s: %s (%03h) reads %h, expected %h", why, regs[k].name, addr, read_data,
                     model[int'(addr)]));
  endtask

  task automatic port_check(logic [15:0] addr, string why);
    longint port = port_of(addr);
    if (port >= 0 && port != longint'(model[int'(addr)]))
      fail($sformatf("%s: port of %s carries %h, register %h", why, regs[index_of[int'(addr)]].name, port,
                     model[int'(addr)]));
  endtask

  task automatic write_check(logic [15:0] addr, logic [31:0] data, logic [31:0] expect_value);
    int k = index_of[int'(addr)];
    transfer(1'b1, addr, data, 4'hF);
    if (read_error !== 1'b0) fail($sformatf("write %h to %s refused", data, regs[k].name));
    if (wait_cycles != 0) fail($sformatf("write of %s took %0d wait states", regs[k].name, wait_cycles));
    model[int'(addr)] = expect_value;
    port_check(addr, $sformatf("writing %h", data));
    read_check(addr, $sformatf("after writing %h", data));
  endtask

  // Field values in range that set every field bit between them, with every unused bit set
  function automatic void patterns(int k, ref logic [31:0] values[$]);
    logic [31:0] m = regs[k].mask;
    values.delete();
    case (regs[k].name)
      "EP_COUNT": values = '{16, 15, 2};
      "CLASS_MODE": values = '{8'hAA, 8'h55, 8'h26};
      "DELAY": values = '{4096, 4095, 256};
      "SCHED_PART": values = '{384, 255, 256};
      "PLANE_MASK": values = '{4'hA, 4'h5, 4'hF};
      "TB_CTRL", "CAL_CTRL", "CTRL": values.delete();
      default: values = '{m, 32'h5A5A_5A5A & m, 32'hA5A5_A5A5 & m};
    endcase
  endfunction

  // one-cycle pulse on a named event input
  task automatic set_source(string source, bit level);
    case (source)
      "drop0": drop_evt[0] = level;
      "drop3": drop_evt[3] = level;
      "crc": drop_evt[RSF_DROP_RX_HDR_CRC] = level;
      "ecc": ecc_corr_evt = level;
      "resync": crd_resync_evt = level;
      "offgrid": cal_pulse_offgrid = level;
      "missing": cal_pulse_missing = level;
      "loaded": cal_tb_loaded = level;
      "swapped": cal_swapped = level;
      "restart": crd_peer_restart_evt = level;
      default: fail($sformatf("test error: no source %s", source));
    endcase
  endtask

  task automatic pulse_event(string source);
    @(negedge clk);
    set_source(source, 1'b1);
    @(negedge clk);
    set_source(source, 1'b0);
    repeat (3) @(negedge clk);
  endtask

  // one event on every counter input, each seen on its own counter only
  task automatic counter_events();
    logic [15:0] counter;
    for (int r = 0; r < 32 + 14; r++) begin
      @(negedge clk);
      if (r < 32) begin
        drop_evt[r] = 1'b1;
        counter = 16'h100 + 16'(4 * r);
      end else if (r < 36) begin
        spr_tx_cell_evt[r-32] = 1'b1;
        counter = 16'h200 + 16'(4 * (r - 32));
      end else if (r < 40) begin
        spr_rx_cell_evt[r-36] = 1'b1;
        counter = 16'h210 + 16'(4 * (r - 36));
      end else
        case (r)
          40: begin
            spr_tx_ctl_evt = 1'b1;
            counter = 16'h220;
          end
          41: begin
            spr_rx_ctl_evt = 1'b1;
            counter = 16'h224;
          end
          42: begin
            ecc_corr_evt = 1'b1;
            counter = 16'h228;
          end
          43: begin
            crd_resync_evt = 1'b1;
            counter = 16'h22C;
          end
          44: begin
            ing_pkt_in_evt = 1'b1;
            counter = 16'h230;
          end
          default: begin
            rsm_pkt_out_evt = 1'b1;
            counter = 16'h234;
          end
        endcase
      @(negedge clk);
      drop_evt = '0;
      spr_tx_cell_evt = '0;
      spr_rx_cell_evt = '0;
      spr_tx_ctl_evt = 1'b0;
      spr_rx_ctl_evt = 1'b0;
      ecc_corr_evt = 1'b0;
      crd_resync_evt = 1'b0;
      ing_pkt_in_evt = 1'b0;
      rsm_pkt_out_evt = 1'b0;
      repeat (4) @(negedge clk);
      model[int'(counter)] = model[int'(counter)] + 1;
      for (int a = 16'h100; a <= 16'h234; a += 4)
        if (index_of.exists(a)) read_check(16'(a), $sformatf("event of %s", regs[index_of[int'(counter)]].name));
    end
  endtask

  // interrupt status bit set by each source
  task automatic int_source(int bit_index, string source);
    transfer(1'b1, 16'h0A0, 32'h7FF, 4'hF);
    model[32'hA0] = 0;
    repeat (2) @(negedge clk);
    case (source)
      "drop": begin
        pulse_event("drop3");
        model[32'h10C]++;
      end
      "ecc": begin
        pulse_event("ecc");
        model[32'h228]++;
      end
      "crc": begin
        pulse_event("crc");
        model[32'h120]++;
      end
      "offgrid": pulse_event("offgrid");
      "missing": pulse_event("missing");
      "loaded": pulse_event("loaded");
      "swapped": pulse_event("swapped");
      "restart": pulse_event("restart");
      "down": begin
        spr_plane_up = 4'b0100;
        repeat (4) @(negedge clk);
        transfer(1'b1, 16'h0A0, 32'h7FF, 4'hF);
        repeat (2) @(negedge clk);
        spr_plane_up = 4'b0000;
        repeat (4) @(negedge clk);
      end
      "up": begin
        spr_plane_up = 4'b0010;
        repeat (4) @(negedge clk);
      end
      default: begin
        sm_fault = 1'b1;
        repeat (4) @(negedge clk);
      end
    endcase
    model[32'hA0] = 32'h1 << bit_index;
    // a header CRC failure is also a drop
    if (source == "crc") model[32'hA0] |= 32'h1 << RSF_INT_DROP;
    read_check(16'h0A0, $sformatf("interrupt source %s", source));
    if (irq !== ((model[32'hA0] & model[32'hA4]) != 0))
      fail($sformatf("irq %b with status %h and enable %h", irq, model[32'hA0], model[32'hA4]));
  endtask

  initial begin
    logic [31:0] values[$];
    logic [15:0] addr;
    logic [55:0] fault_bits;
    logic [47:0] now;
    logic [31:0] word;

    reset_inputs();
    cal_locked = 1'b0;
    crd_quiet = 1'b1;
    cal_rd_ready = 1'b0;
    cal_rd_data = '0;
    foreach (cal_mem[k]) cal_mem[k] = '0;
    build_map();
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    // names in the three copies of the map
    foreach (regs[k])
      if (regs[k].rtl_addr !== regs[k].addr)
        fail($sformatf("rsf_regs.vh puts %s at %h, the map at %h", regs[k].name, regs[k].rtl_addr, regs[k].addr));
    check_header();

    // reset values, the outputs that follow them, and zero wait states
    foreach (regs[k]) begin
      read_check(regs[k].addr, "reset");
      port_check(regs[k].addr, "reset");
    end

    // partial strobes are refused everywhere and change nothing
    foreach (regs[k]) begin
      transfer(1'b1, regs[k].addr, ~model[int'(regs[k].addr)], 4'(1 + k % 14));
      if (read_error !== 1'b1) fail($sformatf("write to %s with strobes %b not refused", regs[k].name, 4'(1 + k % 14)));
    end
    foreach (regs[k]) read_check(regs[k].addr, "after partial writes");

    // read-only registers ignore writes
    foreach (regs[k])
      if (regs[k].access == RO) begin
        transfer(1'b1, regs[k].addr, ~model[int'(regs[k].addr)], 4'hF);
        read_check(regs[k].addr, "after a write to a read-only register");
      end

    // EP_ID while disabled, then the plain registers with their field widths
    write_check(16'h008, 32'hFFFF_FFF5, 32'h5);
    write_check(16'h008, 32'hFFFF_FFFA, 32'hA);
    foreach (regs[k]) begin
      if (regs[k].access != RW || regs[k].name == "EP_ID") continue;
      patterns(k, values);
      // The spec gives ranges for DELAY and SCHED_PART but does not say whether
      // unused bits take part in the clamp, so those two get clean values.
      foreach (values[v])
        write_check(regs[k].addr, values[v] | ((regs[k].name == "DELAY" || regs[k].name == "SCHED_PART") ?
                                               32'h0 : ~regs[k].mask), values[v]);
    end

    // ACT copies stay until a commit reaches a boundary
    foreach (regs[k]) if (regs[k].name.substr(0, 3) == "ACT_") read_check(regs[k].addr, "shadow writes");

    // CTRL bits
    write_check(16'h004, 32'hFFFF_FFFC, 32'h0);
    write_check(16'h004, 32'hFFFF_FFFD, 32'h1);
    write_check(16'h004, 32'hFFFF_FFFE, 32'h2);
    write_check(16'h004, 32'h3, 32'h3);

    // TB_CTRL and CAL_CTRL arms held until the calendar takes them
    write_check(16'h088, 32'hFFFF_FFFF, 32'h1);
    if (csr_tb_arm !== 1'b1) fail("csr_tb_arm low while TB_CTRL is armed");
    pulse_event("loaded");
    model[32'h88] = 0;
    read_check(16'h088, "after the load");
    if (csr_tb_arm !== 1'b0) fail("csr_tb_arm high after the load");
    write_check(16'h094, 32'hFFFF_FFFF, 32'h1);
    if (csr_cal_swap_arm !== 1'b1) fail("csr_cal_swap_arm low while CAL_CTRL is armed");
    pulse_event("swapped");
    model[32'h94] = 0;
    read_check(16'h094, "after the swap");

    // read-only fields at their bits, fault last because it stays up
    cal_locked = 1'b1;
    spr_plane_up = 4'b1001;
    spr_plane_active = 4'b0110;
    cal_bank = 1'b1;
    fault_bits = {24'hC3_5A69, 32'h9E37_79B9};
    sm_fault_status = fault_bits;
    repeat (4) @(negedge clk);
    model[32'h98] = 32'h1;
    model[32'hA8] = fault_bits[31:0];
    model[32'hAC] = {8'h0, fault_bits[55:32]};
    read_check(16'h00C, "status inputs");
    read_check(16'h098, "bank input");
    read_check(16'h0A8, "fault status input");
    read_check(16'h0AC, "fault status input");
    crd_quiet = 1'b0;
    cal_locked = 1'b0;
    repeat (4) @(negedge clk);
    read_check(16'h00C, "quiet and lock low");

    // TB_NOW_HI holds what the TB_NOW_LO read latched
    now = 48'hA1B2_C3D4_E5F6;
    cal_time = now;
    repeat (2) @(negedge clk);
    read_check(16'h08C, "timebase");
    cal_time = 48'h0123_4567_89AB;
    repeat (3) @(negedge clk);
    if (time_latched != now[47:32]) fail("test error: timebase latch model");
    read_check(16'h090, "latched timebase");

    // counters at their offsets and wrapping
    foreach (regs[k]) if (regs[k].addr >= 16'h100 && regs[k].addr <= 16'h234) write_check(regs[k].addr, 32'h0, 32'h0);
    counter_events();
    write_check(16'h22C, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
    pulse_event("resync");
    model[32'h22C] = 0;
    read_check(16'h22C, "counter wrap");

    // interrupt status, write 1 to clear, and irq
    write_check(16'h0A4, 32'h7FF, 32'h7FF);
    int_source(RSF_INT_DROP, "drop");
    int_source(RSF_INT_ECC_CORR, "ecc");
    int_source(RSF_INT_LINK_CRC, "crc");
    int_source(RSF_INT_PLANE_DOWN, "down");
    int_source(RSF_INT_PLANE_UP, "up");
    int_source(RSF_INT_PULSE_OFFGRID, "offgrid");
    int_source(RSF_INT_PULSE_MISSING, "missing");
    int_source(RSF_INT_LOCKED, "loaded");
    int_source(RSF_INT_CAL_SWAPPED, "swapped");
    int_source(RSF_INT_PEER_RESTART, "restart");
    int_source(RSF_INT_FAULT, "fault");
    read_check(16'h00C, "fault input");
    pulse_event("drop0");
    pulse_event("ecc");
    pulse_event("restart");
    model[32'h100]++;
    model[32'h228]++;
    model[32'hA0] = model[32'hA0] | 32'h203;
    read_check(16'h0A0, "three sources");
    transfer(1'b1, 16'h0A0, 32'hFFFF_F800, 4'hF);
    read_check(16'h0A0, "write of zeros to the status bits");
    transfer(1'b1, 16'h0A0, 32'h0000_0202, 4'hF);
    model[32'hA0] = model[32'hA0] & ~32'h202;
    read_check(16'h0A0, "clear of two bits");
    write_check(16'h0A4, 32'h0, 32'h0);
    if (irq !== 1'b0) fail("irq high with every enable clear");
    write_check(16'h0A4, 32'h1, 32'h1);
    if (irq !== 1'b1) fail("irq low with the drop bit set and enabled");

    // calendar words at the corners of the window
    foreach (cal_entries[i]) begin
      automatic int entry = cal_entries[i];
      automatic int waited;
      addr = 16'h4000 + 16'(4 * entry);
      word = 32'hFFFF_FF00 | 32'(8'h35 + 8'(17 * i));
      transfer(1'b0, addr, '0, 4'h0);
      if (read_error !== 1'b0 || read_data !== 32'h0)
        fail($sformatf("calendar entry %0d reads %h pslverr %b before any write", entry, read_data, read_error));
      cal_seen = 0;
      transfer(1'b1, addr, word, 4'hF);
      if (read_error !== 1'b0) fail($sformatf("calendar write %0d refused", entry));
      if (wait_cycles > CAL_WAIT_MAX) fail($sformatf("calendar write took %0d cycles", wait_cycles));
      if (!cal_seen || cal_addr_seen != 12'(entry) || cal_data_seen[6:0] != word[6:0])
        fail($sformatf("calendar write %0d reached entry %0d with %h", entry, cal_addr_seen, cal_data_seen));
      transfer(1'b0, addr, '0, 4'h0);
      waited = wait_cycles;
      if (waited > CAL_WAIT_MAX) fail($sformatf("calendar read took %0d cycles", waited));
      if (read_error !== 1'b0 || read_data !== {24'h0, ^word[6:0], word[6:0]})
        fail($sformatf("calendar entry %0d reads %h, expected %h", entry, read_data, {24'h0, ^word[6:0], word[6:0]}));
    end

    // every hole below the calendar and above it, and unaligned offsets
    cal_seen = 0;
    for (int a = 0; a < 32'h1_0000; a += 4) begin
      if (index_of.exists(a) || (a >= 32'h4000 && a < 32'h8000)) continue;
      transfer(1'b0, 16'(a), '0, 4'h0);
      if (read_error !== 1'b1 || wait_cycles != 0)
        fail($sformatf("read of hole %04x: pslverr %b after %0d wait states", a, read_error, wait_cycles));
      transfer(1'b1, 16'(a), 32'hFFFF_FFFF, 4'hF);
      if (read_error !== 1'b1 || wait_cycles != 0)
        fail($sformatf("write to hole %04x: pslverr %b after %0d wait states", a, read_error, wait_cycles));
      holes++;
    end
    foreach (unaligned[i]) begin
      addr = unaligned[i];
      transfer(1'b0, addr, '0, 4'h0);
      if (read_error !== 1'b1) fail($sformatf("read of unaligned offset %04x not refused", addr));
      transfer(1'b1, addr, 32'hFFFF_FFFF, 4'hF);
      if (read_error !== 1'b1) fail($sformatf("write to unaligned offset %04x not refused", addr));
      holes++;
    end
    if (cal_seen) fail("an access to a hole reached the calendar");
    foreach (regs[k]) read_check(regs[k].addr, "after the holes");

    // COMMIT: write-only, and the ACT copies take the shadows at the next boundary
    write_check(16'h020, 32'h9, 32'h9);
    write_check(16'h024, 32'd7, 32'd7);
    write_check(16'h028, 32'h16, 32'h16);
    write_check(16'h02C, 32'd3333, 32'd3333);
    transfer(1'b1, 16'h010, 32'hFFFF_FFFF, 4'hF);
    if (read_error !== 1'b0) fail("COMMIT write refused");
    commit_pending = 1;
    read_check(16'h00C, "commit pending");
    read_check(16'h010, "COMMIT read");
    @(negedge clk);
    cal_sf_start = 1'b1;
    @(negedge clk);
    cal_sf_start = 1'b0;
    repeat (2) @(negedge clk);
    commit_pending = 0;
    model[32'h30] = 32'h9;
    model[32'h34] = 32'd7;
    model[32'h38] = 32'h16;
    model[32'h3C] = 32'd3333;
    foreach (regs[k]) begin
      read_check(regs[k].addr, "after the boundary");
      port_check(regs[k].addr, "after the boundary");
    end

    $display("%0d register reads checked, %0d holes", checked, holes);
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
