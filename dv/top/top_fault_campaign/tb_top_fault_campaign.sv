// Single-bit upsets in every rsf_preg of one endpoint, each expected on fault within 2 cycles

// The flipped word is captured first, because a force whose right side reads the forced
// register would be a combinational loop.
`define INJ_FLIP(path, width) \
  if (position < width) begin \
    flip_value = INJ_MAX_WIDTH'(path.value_q); \
    flip_value[position] = ~flip_value[position]; \
    force path.value_q = flip_value[width-1:0]; \
  end else begin \
    flip_parity = ~path.parity_q; \
    force path.parity_q = flip_parity; \
  end

`define INJ_RELEASE(path) \
  begin \
    release path.value_q; \
    release path.parity_q; \
  end

module tb_top_fault_campaign;
  `include "rsf_params.vh"
  `include "rsf_regs.vh"

  localparam int HALF_PERIOD = 8;
  localparam int DEFAULT_FLIPS = 2000;
  localparam int DEFAULT_SEED = 11;
  localparam int DETECT_CYCLES = 2;
  localparam int LATE_CYCLES = 32;
  localparam int CONTROL_EVERY = 50;
  localparam int TARGET_PERCENT = 99;
  localparam int RESET_CYCLES = 3;
  localparam int SETTLE_CYCLES = 4;
  localparam int MIN_RUN = 24;
  localparam int MAX_RUN = 160;
  localparam int APB_TIMEOUT = 64;
  localparam int PULSE_WIDTH = 4;
  localparam string DUT_SCOPE = "tb_top_fault_campaign.u_dut.";
  localparam string CENSUS_LEAF = ".u_census";

  `include "rsf_inject_sites.svh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  logic [RSF_AXIS_W-1:0] s_axis_tdata = '0;
  logic [RSF_AXIS_KEEP_W-1:0] s_axis_tkeep = '0;
  logic s_axis_tlast = 1'b0;
  logic [RSF_EP_W-1:0] s_axis_tdest = '0;
  logic [RSF_CLASS_W-1:0] s_axis_tuser = '0;
  logic s_axis_tvalid = 1'b0;
  wire s_axis_tready;
  wire [RSF_AXIS_W-1:0] m_axis_tdata;
  wire [RSF_AXIS_KEEP_W-1:0] m_axis_tkeep;
  wire m_axis_tlast;
  wire [RSF_EP_W-1:0] m_axis_tid;
  wire [RSF_CLASS_W-1:0] m_axis_tdest;
  wire [2:0] m_axis_tuser;
  wire m_axis_tvalid;
  logic m_axis_tready = 1'b0;
  wire [RSF_NUM_PLANES*RSF_LINK_W-1:0] pl_tx_data;
  wire [RSF_NUM_PLANES-1:0] pl_tx_valid;
  logic [RSF_NUM_PLANES-1:0] pl_tx_credit = '0;
  logic [RSF_NUM_PLANES*RSF_LINK_W-1:0] pl_rx_data = '0;
  logic [RSF_NUM_PLANES-1:0] pl_rx_valid = '0;
  wire [RSF_NUM_PLANES-1:0] pl_rx_credit;
  logic sf_pulse = 1'b0;
  logic [RSF_APB_AW-1:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire fault;
  wire irq;

  logic [INJ_MAX_WIDTH-1:0] flip_value;
  logic flip_parity;
  int first_bit[INJ_NUM_REGS];
  int harness_errors = 0;
  longint watchdog_cycles;

  always #HALF_PERIOD clk = ~clk;

  rsf_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tdest (s_axis_tdest),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tid   (m_axis_tid),
      .m_axis_tdest (m_axis_tdest),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .pl_tx_data   (pl_tx_data),
      .pl_tx_valid  (pl_tx_valid),
      .pl_tx_credit (pl_tx_credit),
      .pl_rx_data   (pl_rx_data),
      .pl_rx_valid  (pl_rx_valid),
      .pl_rx_credit (pl_rx_credit),
      .sf_pulse     (sf_pulse),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (4'hF),
      .pprot        (3'b000),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .latent_fault (1'b0),
      .fault        (fault),
      .irq          (irq)
  );

  // Planes looped back, so the endpoint sees its own cells and credits
  always @(posedge clk) begin
    pl_rx_data   <= pl_tx_data;
    pl_rx_valid  <= pl_tx_valid;
    pl_tx_credit <= pl_rx_credit;
  end

  // Superframe pulse and cycle count
  always @(posedge clk) begin
    cycle <= cycle + 1;
    sf_pulse <= (cycle % RSF_SF_CYCLES) < PULSE_WIDTH;
    if (cycle > watchdog_cycles) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // Host traffic, random packets of 4 to 32 full beats
  int beats_left = 0;
  always @(posedge clk) begin
    m_axis_tready <= $urandom_range(0, 3) != 0;
    if (!rst_n) begin
      s_axis_tvalid <= 1'b0;
      beats_left = 0;
    end else begin
      if (s_axis_tvalid && s_axis_tready) beats_left--;
      if (!s_axis_tvalid || s_axis_tready) begin
        if (beats_left == 0) begin
          beats_left = $urandom_range(RSF_AXIS_BEATS_PER_CELL, 8 * RSF_AXIS_BEATS_PER_CELL);
          s_axis_tdest <= RSF_EP_W'($urandom);
          s_axis_tuser <= RSF_CLASS_W'($urandom);
        end
        s_axis_tvalid <= $urandom_range(0, 7) != 0;
        s_axis_tdata  <= {4{$urandom}};
        s_axis_tkeep  <= '1;
        s_axis_tlast  <= beats_left == 1;
      end
    end
  end

  task automatic apb_access(input bit write, input bit [15:0] addr, input bit [31:0] data,
                            output bit [31:0] rdata);
    int waited = 0;
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= data;
    @(posedge clk);
    penable <= 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (!pready && waited < APB_TIMEOUT);
    rdata = prdata;
    if (!pready || pslverr) begin
      $display("HARNESS ERROR: APB %s of %04x, pready %b pslverr %b", write ? "write" : "read",
               addr, pready, pslverr);
      harness_errors++;
    end
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic write_reg(bit [15:0] addr, bit [31:0] data);
    bit [31:0] unused;
    apb_access(1'b1, addr, data, unused);
  endtask

  // Reset, then enable with fail-silent left at its default
  task automatic restart_block();
    rst_n <= 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    repeat (SETTLE_CYCLES) @(posedge clk);
    write_reg(RSF_REG_EP_ID, 32'($urandom_range(0, RSF_NUM_EP - 1)));
    write_reg(RSF_REG_CTRL, (1 << RSF_CTRL_ENABLE) | (1 << RSF_CTRL_FAIL_SILENT));
  endtask

  // The committed sites must match the rsf_preg instances in the design
  task automatic check_census();
    int index[string];
    int census_count = rsf_census_pkg::census_path.size();
    int stale = 0;
    for (int n = 0; n < INJ_NUM_REGS; n++) index[inj_path[n]] = n;
    for (int n = 0; n < census_count; n++) begin
      string path = rsf_census_pkg::census_path[n];
      path = path.substr(DUT_SCOPE.len(), path.len() - CENSUS_LEAF.len() - 1);
      if (!index.exists(path)) begin
        $display("HARNESS ERROR: rsf_preg %s is missing from the injection sites", path);
        stale++;
      end else if (inj_width[index[path]] != rsf_census_pkg::census_width[n]) begin
        $display("HARNESS ERROR: rsf_preg %s has WIDTH %0d, the sites say %0d", path,
                 rsf_census_pkg::census_width[n], inj_width[index[path]]);
        stale++;
      end
    end
    if (census_count != INJ_NUM_REGS) begin
      $display("HARNESS ERROR: %0d rsf_preg instances in the design, %0d injection sites",
               census_count, INJ_NUM_REGS);
      stale++;
    end
    if (stale != 0) $fatal(1, "injection sites are stale, rerun scripts/gen_inject.py");
    $display("census: %0d rsf_preg instances and %0d protected bits match the sites", census_count,
             INJ_NUM_BITS);
  endtask

  function automatic int site_of(int bit_index);
    int low = 0;
    int high = INJ_NUM_REGS - 1;
    while (low < high) begin
      int middle = (low + high + 1) / 2;
      if (first_bit[middle] <= bit_index) low = middle;
      else high = middle - 1;
    end
    return low;
  endfunction

  function automatic string unit_of(string path);
    for (int n = 0; n < path.len(); n++) if (path[n] == ".") return path.substr(0, n - 1);
    return path;
  endfunction

  // Reset, run a while, and confirm fault is low; every CONTROL_EVERY-th call also watches
  // a flip-free window so that no fault is credited to an upset by mistake.
  task automatic prepare(int number, output bit ready);
    restart_block();
    repeat ($urandom_range(MIN_RUN, MAX_RUN)) @(posedge clk);
    if (number % CONTROL_EVERY == 0) repeat (LATE_CYCLES) @(posedge clk);
    ready = !fault;
    if (!ready) $display("HARNESS ERROR: fault high without a flip before flip %0d", number);
  endtask

  // Upset in mid-cycle, held only until the register loads again
  task automatic upset(int site, int position, output int latency);
    @(negedge clk);
    inj_flip(site, position);
    #1;
    inj_release(site);
    latency = 0;
    for (int waited = 1; waited <= LATE_CYCLES && latency == 0; waited++) begin
      @(posedge clk);
      #1;
      if (fault) latency = waited;
    end
  endtask

  function automatic string bit_name(int site, int position);
    if (position < inj_width[site]) return $sformatf("%s.value_q[%0d]", inj_path[site], position);
    return $sformatf("%s.parity_q", inj_path[site]);
  endfunction

  function automatic void report_miss(string label, int number, int site, int position,
                                      int latency);
    if (latency == 0)
      $display(
          "MISS %s %0d: %s, no fault within %0d cycles",
          label,
          number,
          bit_name(
              site, position
          ),
          LATE_CYCLES
      );
    else
      $display(
          "MISS %s %0d: %s, fault after %0d cycles",
          label,
          number,
          bit_name(
              site, position
          ),
          latency
      );
  endfunction

  initial begin
    int flips;
    int seed;
    int injected;
    int total;
    int detected;
    int late;
    int spurious;
    int fsm_bits;
    int fsm_detected;
    int fsm_late;
    bit target_met;
    int latency_count[DETECT_CYCLES+1];
    int unit_flips[string];
    int unit_misses[string];
    real percent;

    if (!$value$plusargs("flips=%d", flips)) flips = DEFAULT_FLIPS;
    if (!$value$plusargs("seed=%d", seed)) seed = DEFAULT_SEED;
    void'($urandom(seed));
    watchdog_cycles = 100_000 + longint'(flips) * 1_000;
    foreach (latency_count[n]) latency_count[n] = 0;
    detected = 0;
    late = 0;
    spurious = 0;

    total = 0;
    for (int n = 0; n < INJ_NUM_REGS; n++) begin
      first_bit[n] = total;
      total += inj_width[n] + 1;
    end
    if (total != INJ_NUM_BITS)
      $fatal(1, "site table adds up to %0d bits, not %0d", total, INJ_NUM_BITS);

    @(posedge clk);
    check_census();

    // Random campaign, uniform over all protected bits
    for (int flip = 0; flip < flips; flip++) begin
      int bit_index;
      int site;
      int position;
      int latency;
      bit ready;
      string unit;

      prepare(flip, ready);
      if (!ready) begin
        spurious++;
        continue;
      end

      bit_index = $urandom_range(0, INJ_NUM_BITS - 1);
      site = site_of(bit_index);
      position = bit_index - first_bit[site];
      unit = unit_of(inj_path[site]);
      upset(site, position, latency);

      unit_flips[unit] = unit_flips.exists(unit) ? unit_flips[unit] + 1 : 1;
      if (latency >= 1 && latency <= DETECT_CYCLES) begin
        detected++;
        latency_count[latency]++;
      end else begin
        unit_misses[unit] = unit_misses.exists(unit) ? unit_misses[unit] + 1 : 1;
        if (latency != 0) late++;
        report_miss("flip", flip, site, position, latency);
      end
    end

    // Every bit of every FSM state register once, outside the campaign figure
    fsm_bits = 0;
    fsm_detected = 0;
    fsm_late = 0;
    for (int site = 0; site < INJ_NUM_REGS; site++) begin
      if (!inj_fsm[site]) continue;
      for (int position = 0; position <= inj_width[site]; position++) begin
        int latency;
        bit ready;
        prepare(fsm_bits, ready);
        if (!ready) begin
          spurious++;
          continue;
        end
        upset(site, position, latency);
        fsm_bits++;
        if (latency >= 1 && latency <= DETECT_CYCLES) fsm_detected++;
        else begin
          if (latency != 0) fsm_late++;
          report_miss("fsm", fsm_bits, site, position, latency);
        end
      end
    end

    foreach (unit_flips[unit])
    $display(
        "unit %s: %0d flips, %0d missed",
        unit,
        unit_flips[unit],
        unit_misses.exists(
            unit
        ) ? unit_misses[unit] : 0
    );
    $display("latency: %0d flips seen after 1 cycle, %0d after 2, %0d later", latency_count[1],
             latency_count[2], late);
    $display("FSM state registers: %0d of %0d bits detected within %0d cycles", fsm_detected,
             fsm_bits, DETECT_CYCLES);

    injected = flips - spurious;
    percent  = injected == 0 ? 0.0 : 100.0 * detected / injected;
    $display("flips %0d, detected %0d within %0d cycles, %0.2f%%", injected, detected,
             DETECT_CYCLES, percent);
    target_met = injected > 0 && 100 * detected >= TARGET_PERCENT * injected;
    if (target_met) $display("TARGET fault-campaign MET");
    else $display("TARGET fault-campaign MISSED %0.2f%%", percent);

    // Verdict on the figure and on every late flip, FSM sweep included
    harness_errors += spurious;
    if (harness_errors != 0 || !target_met || late + fsm_late != 0)
      $fatal(1, "TEST FAILED with %0d harness errors, %0d flips seen later than %0d cycles, target %s",
             harness_errors, late + fsm_late, DETECT_CYCLES, target_met ? "met" : "missed");
    $display("TEST PASSED");
    $finish;
  end

endmodule
