// Cells with a bad CRC-8, a bad CRC-16, a wrong address or a disabled source are dropped and counted in filter order

module tb_top_plane_rx_filter;
  import rsf_tb_pkg::*;

  localparam int VICTIM = 1;
  localparam int VICTIM_EP_COUNT = 5;
  localparam bit [15:0] VICTIM_PEER_EN = 16'hFFEF;
  localparam int DISABLED_PEER = 4;
  localparam int INJECTED = 96;
  localparam int MIN_PER_REASON = 12;

  // Kinds of made-up cell, several failing more than one check
  typedef enum int {
    HDR_CRC_DATA,
    HDR_CRC_ALL,
    CTL_CRC_CTRL,
    CTL_CRC_ALL,
    CTL_CRC_KEEPALIVE,
    MISROUTE_DATA,
    MISROUTE_CTRL,
    MISROUTE_KEEPALIVE,
    MISROUTE_SCHED,
    DISABLED_PEER_DATA,
    DISABLED_COUNT_DATA,
    DISABLED_PEER_CTRL,
    DISABLED_COUNT_CTRL,
    DISABLED_COUNT_SCHED,
    NUM_KINDS
  } cell_kind_e;

  int expected[RSF_NUM_DROPS];
  longint credit_low[TB_NUM_PLANES];
  longint credit_high[TB_NUM_PLANES];
  longint credit_base[TB_NUM_PLANES];
  bit watch_credit;

  function automatic bit [63:0] header(int dst, int src, int cls, int kind, bit sop, bit eop,
                                       int size);
    bit [63:0] hdr = '0;
    hdr[RSF_HDR_DST_HI:RSF_HDR_DST_LO] = 4'(dst);
    hdr[RSF_HDR_SRC_HI:RSF_HDR_SRC_LO] = 4'(src);
    hdr[RSF_HDR_CLASS_HI:RSF_HDR_CLASS_LO] = 2'(cls);
    hdr[RSF_HDR_KIND_HI:RSF_HDR_KIND_LO] = 2'(kind);
    hdr[RSF_HDR_SEQ_HI:RSF_HDR_SEQ_LO] = kind == RSF_KIND_KEEPALIVE ? 12'd0 : 12'($urandom);
    hdr[RSF_HDR_TS_HI:RSF_HDR_TS_LO] = 24'($urandom);
    hdr[RSF_HDR_SOP] = sop;
    hdr[RSF_HDR_EOP] = eop;
    hdr[RSF_HDR_SIZE_HI:RSF_HDR_SIZE_LO] = 6'(size);
    hdr[RSF_HDR_CRC_HI:RSF_HDR_CRC_LO] = rsf_crc8(hdr[63:8]);
    return hdr;
  endfunction

  // Control payload with no valid lane and no restart, or a keepalive naming its plane
  function automatic bit [RSF_CELL_BITS-1:0] framed_payload(bit keepalive, int plane, bit crc_good);
    bit [RSF_CELL_BITS-1:0] payload = '0;
    if (keepalive) begin
      payload[RSF_KA_PLANE_HI:RSF_KA_PLANE_LO] = 2'(plane);
      payload[RSF_KA_COUNT_HI:RSF_KA_COUNT_LO] = 16'($urandom);
    end
    payload[RSF_CTL_CRC_HI:RSF_CTL_CRC_LO] = rsf_crc16(payload) ^ (crc_good ? 16'h0 : 16'h0100);
    return payload;
  endfunction

  function automatic bit [RSF_CELL_BITS-1:0] data_payload();
    bit [RSF_CELL_BITS-1:0] payload;
    for (int w = 0; w < RSF_CELL_BITS / 32; w++) payload[32*w+:32] = $urandom;
    return payload;
  endfunction

  function automatic rsf_cell make_cell(cell_kind_e kind, int plane);
    rsf_cell item = new;
    int other = VICTIM ^ 2;
    case (kind)
      HDR_CRC_DATA: begin
        item.hdr = header(VICTIM, 0, $urandom_range(3), RSF_KIND_CREDIT, 1, 1, 0);
        item.payload = data_payload();
      end
      HDR_CRC_ALL: begin
        item.hdr = header(other, 6, 0, RSF_KIND_CTRL, 1, 1, 0);
        item.payload = framed_payload(0, plane, 0);
      end
      CTL_CRC_CTRL: begin
        item.hdr = header(VICTIM, 0, 0, RSF_KIND_CTRL, 1, 1, 0);
        item.payload = framed_payload(0, plane, 0);
      end
      CTL_CRC_ALL: begin
        item.hdr = header(other, 7, 0, RSF_KIND_CTRL, 1, 1, 0);
        item.payload = framed_payload(0, plane, 0);
      end
      CTL_CRC_KEEPALIVE: begin
        item.hdr = header(3, 3, 0, RSF_KIND_KEEPALIVE, 1, 1, 0);
        item.payload = framed_payload(1, plane, 0);
      end
      MISROUTE_DATA: begin
        item.hdr = header(other, 9, $urandom_range(3), RSF_KIND_CREDIT, 1, 1, 0);
        item.payload = data_payload();
      end
      MISROUTE_CTRL: begin
        item.hdr = header(0, DISABLED_PEER, 0, RSF_KIND_CTRL, 1, 1, 0);
        item.payload = framed_payload(0, plane, 1);
      end
      MISROUTE_KEEPALIVE: begin
        item.hdr = header(VICTIM, 2, 0, RSF_KIND_KEEPALIVE, 1, 1, 0);
        item.payload = framed_payload(1, plane, 1);
      end
      MISROUTE_SCHED: begin
        item.hdr = header(other, 0, 3, RSF_KIND_SCHED, 1, 1, 0);
        item.payload = data_payload();
      end
      DISABLED_PEER_DATA: begin
        item.hdr = header(VICTIM, DISABLED_PEER, $urandom_range(3), RSF_KIND_CREDIT, 1, 1, 0);
        item.payload = data_payload();
      end
      DISABLED_COUNT_DATA: begin
        item.hdr = header(VICTIM, 6, $urandom_range(3), RSF_KIND_CREDIT, 1, 0, 3);
        item.payload = data_payload();
      end
      DISABLED_PEER_CTRL: begin
        item.hdr = header(VICTIM, DISABLED_PEER, 0, RSF_KIND_CTRL, 1, 1, 0);
        item.payload = framed_payload(0, plane, 1);
      end
      DISABLED_COUNT_CTRL: begin
        item.hdr = header(VICTIM, 12, 0, RSF_KIND_CTRL, 1, 1, 0);
        item.payload = framed_payload(0, plane, 1);
      end
      default: begin
        item.hdr = header(VICTIM, 6, 3, RSF_KIND_SCHED, 1, 1, 0);
        item.payload = data_payload();
      end
    endcase
    if (kind == HDR_CRC_DATA || kind == HDR_CRC_ALL) begin
      int bit_index = $urandom_range(7);
      item.hdr[bit_index] = !item.hdr[bit_index];
    end
    return item;
  endfunction

  // Cells into the victim less credit pulses out of it. Its lowest value in a quiet stretch after
  // start-up is the empty buffer, since start-up may advertise more than once while the planes come
  // up. Later it stays within two cells of that and comes back to it.
  always @(posedge tb_top.h.clk)
    if (watch_credit)
      for (int q = 0; q < TB_NUM_PLANES; q++) begin
        automatic longint held = tb_top.h.plane[q].cells_out[VICTIM] -
            tb_top.h.plane[q].rx_credit_pulses[VICTIM];
        if (held < credit_low[q]) credit_low[q] = held;
        if (held > credit_high[q]) credit_high[q] = held;
      end

  task automatic reset_credit_range();
    for (int q = 0; q < TB_NUM_PLANES; q++) begin
      credit_low[q]  = 64'h7FFF_FFFF_FFFF_FFFF;
      credit_high[q] = -64'h7FFF_FFFF_FFFF_FFFF;
    end
  endtask

  initial if (tb_top.h.selected("top_plane_rx_filter")) begin
    longint boundary;
    bit [31:0] value;
    int counts[RSF_NUM_DROPS];

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 500_000;
    tb_top.h.bring_up();

    // One endpoint more on the victim with its peer bit clear, so both source rules can fail alone
    tb_top.h.write_reg(VICTIM, RSF_REG_PEER_EN, VICTIM_PEER_EN);
    tb_top.h.commit_all(16'h1 << VICTIM, RSF_REG_EP_COUNT, VICTIM_EP_COUNT, RSF_REG_ACT_EP_COUNT,
                        boundary);
    tb_top.h.write_reg(VICTIM, RSF_REG_INT_STATUS, '1);

    reset_credit_range();
    watch_credit = 1;
    tb_top.h.wait_cycles(2 * tb_top.h.cfg.refresh);
    for (int q = 0; q < TB_NUM_PLANES; q++) credit_base[q] = credit_low[q];
    reset_credit_range();
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.queue_random(e, 50, RSF_MIN_PKT_BYTES, 1500, 16'hF, 4'hF);

    // Made-up cells on every plane among the real ones
    for (int n = 0; n < INJECTED; n++) begin
      automatic int plane = $urandom_range(TB_NUM_PLANES - 1);
      automatic cell_kind_e kind = cell_kind_e'(n % NUM_KINDS);
      automatic rsf_cell item = make_cell(kind, plane);
      automatic int reason = tb_top.h.model.rx_filter_verdict(VICTIM, item.hdr, item.payload,
                                                              VICTIM_EP_COUNT, VICTIM_PEER_EN);
      if (reason < 0) tb_top.h.sb.error($sformatf("made-up cell of kind %s passes the filter model", kind.name()));
      else begin
        expected[reason]++;
        tb_top.h.model.exp_drop[VICTIM][reason]++;
      end
      tb_top.h.plane[plane].inject(VICTIM, item, tb_top.h.cycle);
      tb_top.h.wait_cycles($urandom_range(300, 60));
    end

    tb_top.h.wait_quiescent(300_000, 2 * tb_top.h.cfg.refresh + 512);

    // The receive buffers are empty at times once traffic has drained
    for (int q = 0; q < TB_NUM_PLANES; q++) credit_low[q] = 64'h7FFF_FFFF_FFFF_FFFF;
    tb_top.h.wait_cycles(2 * tb_top.h.cfg.refresh);
    watch_credit = 0;
    tb_top.h.final_checks(1, 1);

    for (int r = RSF_DROP_RX_HDR_CRC; r <= RSF_DROP_RX_SRC_DISABLED; r++) begin
      tb_top.h.read_reg(VICTIM, RSF_REG_DROP_BASE + 16'(4 * r), value);
      $display("ep%0d: receive drop counter %0d reads %0d, %0d made-up cells aimed at it", VICTIM, r,
               value, expected[r]);
      if (expected[r] < MIN_PER_REASON)
        tb_top.h.sb.error($sformatf("only %0d made-up cells for drop counter %0d", expected[r], r));
    end
    for (int q = 0; q < TB_NUM_PLANES; q++) begin
      credit_low[q] -= credit_base[q];
      credit_high[q] -= credit_base[q];
      $display("ep%0d: plane %0d receive buffer held up to %0d cells by the credit count, and %0d at the end",
               VICTIM, q, credit_high[q], credit_low[q]);
      if (credit_low[q] != 0 || credit_high[q] > RSF_RX_BUF_CELLS)
        tb_top.h.sb.error($sformatf(
                          "ep%0d: plane %0d cells less returned credits reached %0d and ended at %0d, want at most %0d and 0",
                          VICTIM, q, credit_high[q], credit_low[q], RSF_RX_BUF_CELLS));
    end
    tb_top.h.read_reg(VICTIM, RSF_REG_INT_STATUS, value);
    if (!value[RSF_INT_LINK_CRC] || value[RSF_INT_PLANE_DOWN])
      tb_top.h.sb.error($sformatf("ep%0d: INT_STATUS %08x, want LINK_CRC set and PLANE_DOWN clear",
                                  VICTIM, value));
    tb_top.h.read_reg(VICTIM, RSF_REG_STATUS, value);
    if (value[RSF_STATUS_PLANE_UP_HI:RSF_STATUS_PLANE_UP_LO] != 4'hF)
      tb_top.h.sb.error($sformatf("ep%0d: STATUS %08x, a plane is down", VICTIM, value));
    tb_top.h.finish("top_plane_rx_filter");
  end
endmodule
