// APB4 register block.
// Address decode and read data are registered in the setup phase, and every
// access outside the calendar completes in its first access cycle, unless it
// began while the core was still in reset. Writes
// take effect at the end of the access phase under pstrb. Mode registers are
// written to shadow copies and become active in the cycle after the first
// superframe start that follows a commit.
module rsf_csr (
    clk,
    rst_n,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq,
    csr_enable,
    csr_fail_silent,
    csr_ep_id,
    csr_plane_mask,
    csr_ep_count,
    csr_class_mode,
    csr_delay,
    csr_peer_en,
    csr_ka_period,
    csr_ka_timeout,
    csr_refresh,
    csr_quiet,
    csr_gap_timeout,
    csr_sched_timeout,
    csr_sched_part,
    csr_quantum,
    csr_drain_rate,
    csr_voq_cap,
    csr_tv_period,
    csr_tb_load,
    csr_tb_arm,
    csr_cal_wr_valid,
    csr_cal_addr,
    csr_cal_wr_data,
    csr_cal_rd_valid,
    csr_cal_swap_arm,
    csr_chk,
    cal_time,
    cal_sf_start,
    cal_locked,
    cal_tb_loaded,
    cal_swapped,
    cal_bank,
    cal_pulse_offgrid,
    cal_pulse_missing,
    cal_rd_ready,
    cal_rd_data,
    spr_plane_up,
    spr_plane_active,
    spr_tx_cell_evt,
    spr_rx_cell_evt,
    spr_tx_ctl_evt,
    spr_rx_ctl_evt,
    crd_quiet,
    crd_resync_evt,
    crd_peer_restart_evt,
    ing_pkt_in_evt,
    rsm_pkt_out_evt,
    ecc_corr_evt,
    drop_evt,
    drop_twice,
    sm_fault,
    sm_fault_status,
    sm_latent
);

  // The shared include files hold constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  `include "rsf_regs.vh"
  `include "rsf_drop.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DataW = 32;
  localparam integer StrbW = DataW / 8;
  localparam integer StatusW = RSF_NUM_UNITS * RSF_CHK_W;
  localparam integer FaultHiW = StatusW - DataW;
  localparam integer TimeHiW = RSF_TIME_W - DataW;
  localparam integer QuantumW = RSF_NUM_CLASSES * RSF_QUANTUM_W;
  localparam integer ModeW = RSF_NUM_CLASSES * RSF_MODE_W;
  localparam integer NumErr = 5;

  // Traffic counters, indexed by word offset from the first one
  localparam [DataW-1:0] TrafficBase = {16'd0, RSF_REG_TX_CELLS_BASE};
  localparam integer TrafficTxCells = 0;
  localparam integer TrafficRxCells = ({16'd0, RSF_REG_RX_CELLS_BASE} - TrafficBase) / 4;
  localparam integer TrafficTxCtrl = ({16'd0, RSF_REG_TX_CTRL} - TrafficBase) / 4;
  localparam integer TrafficRxCtrl = ({16'd0, RSF_REG_RX_CTRL} - TrafficBase) / 4;
  localparam integer TrafficEccCorr = ({16'd0, RSF_REG_ECC_CORR} - TrafficBase) / 4;
  localparam integer TrafficResync = ({16'd0, RSF_REG_RESYNC_CNT} - TrafficBase) / 4;
  localparam integer TrafficPktsIn = ({16'd0, RSF_REG_PKTS_IN} - TrafficBase) / 4;
  localparam integer TrafficPktsOut = ({16'd0, RSF_REG_PKTS_OUT} - TrafficBase) / 4;
  localparam integer NumTraffic = TrafficPktsOut + 1;

  // Address window sizes in bytes
  localparam integer DropSpanInt = RSF_NUM_DROPS * 4;
  localparam integer TrafficSpanInt = NumTraffic * 4;
  localparam integer CalSpanInt = RSF_CAL_WORDS / 2 * 4;
  localparam [RSF_APB_AW-1:0] DropSpan = DropSpanInt[RSF_APB_AW-1:0];
  localparam [RSF_APB_AW-1:0] TrafficSpan = TrafficSpanInt[RSF_APB_AW-1:0];
  localparam [RSF_APB_AW-1:0] CalSpan = CalSpanInt[RSF_APB_AW-1:0];

  localparam integer DropIndexW = 5;
  localparam integer TrafficIndexW = 4;
  localparam integer CalStatusBank = 0;

  input wire clk;
  input wire rst_n;
  input wire [RSF_APB_AW-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [DataW-1:0] pwdata;
  input wire [StrbW-1:0] pstrb;
  // Protection attributes are accepted and ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [DataW-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;
  output wire csr_enable;
  output wire csr_fail_silent;
  output wire [RSF_EP_W-1:0] csr_ep_id;
  output wire [RSF_NUM_PLANES-1:0] csr_plane_mask;
  output wire [RSF_EPCNT_W-1:0] csr_ep_count;
  output wire [ModeW-1:0] csr_class_mode;
  output wire [RSF_D_W-1:0] csr_delay;
  output wire [RSF_NUM_EP-1:0] csr_peer_en;
  output wire [RSF_TMO_W-1:0] csr_ka_period;
  output wire [RSF_TMO_W-1:0] csr_ka_timeout;
  output wire [RSF_TMO_W-1:0] csr_refresh;
  output wire [RSF_TMO_W-1:0] csr_quiet;
  output wire [RSF_TMO_W-1:0] csr_gap_timeout;
  output wire [RSF_TMO_W-1:0] csr_sched_timeout;
  output wire [RSF_PART_W-1:0] csr_sched_part;
  output wire [QuantumW-1:0] csr_quantum;
  output wire [RSF_TMO_W-1:0] csr_drain_rate;
  output wire [RSF_VOQ_CNT_W-1:0] csr_voq_cap;
  output wire [RSF_TMO_W-1:0] csr_tv_period;
  output wire [RSF_TIME_W-1:0] csr_tb_load;
  output wire csr_tb_arm;
  output wire csr_cal_wr_valid;
  output wire [RSF_CAL_AW-2:0] csr_cal_addr;
  output wire [RSF_CAL_ENTRY_W-1:0] csr_cal_wr_data;
  output wire csr_cal_rd_valid;
  output wire csr_cal_swap_arm;
  output wire [RSF_CHK_W-1:0] csr_chk;
  input wire [RSF_TIME_W-1:0] cal_time;
  input wire cal_sf_start;
  input wire cal_locked;
  input wire cal_tb_loaded;
  input wire cal_swapped;
  input wire cal_bank;
  input wire cal_pulse_offgrid;
  input wire cal_pulse_missing;
  input wire cal_rd_ready;
  input wire [RSF_CAL_ENTRY_W-1:0] cal_rd_data;
  input wire [RSF_NUM_PLANES-1:0] spr_plane_up;
  input wire [RSF_NUM_PLANES-1:0] spr_plane_active;
  input wire [RSF_NUM_PLANES-1:0] spr_tx_cell_evt;
  input wire [RSF_NUM_PLANES-1:0] spr_rx_cell_evt;
  input wire spr_tx_ctl_evt;
  input wire spr_rx_ctl_evt;
  input wire crd_quiet;
  input wire crd_resync_evt;
  input wire crd_peer_restart_evt;
  input wire ing_pkt_in_evt;
  input wire rsm_pkt_out_evt;
  input wire ecc_corr_evt;
  input wire [RSF_NUM_DROPS-1:0] drop_evt;
  input wire [RSF_NUM_DROPS-1:0] drop_twice;
  input wire sm_fault;
  input wire [StatusW-1:0] sm_fault_status;
  input wire sm_latent;

  wire [NumErr-1:0] reg_err;

  // APB phases
  wire setup;
  wire late_setup;
  wire request;
  wire access;
  wire write_access;
  wire ready_q;
  reg ready_d;
  wire slverr_q;
  reg slverr_d;
  wire cal_pend_q;
  reg cal_pend_d;
  wire cal_write_q;
  wire [RSF_CAL_AW-2:0] cal_addr_q;
  wire [RSF_CAL_ENTRY_W-1:0] cal_wdata_q;
  reg [DataW-1:0] prdata_q;
  reg [DataW-1:0] prdata_d;

  // address decode
  wire aligned;
  wire in_cal;
  wire in_drop;
  wire in_traffic;
  wire cal_op;
  wire [RSF_APB_AW-1:0] cal_offset;
  wire [RSF_APB_AW-1:0] drop_offset;
  wire [RSF_APB_AW-1:0] traffic_offset;
  wire [DropIndexW-1:0] drop_index;
  wire [TrafficIndexW-1:0] traffic_index;
  reg read_hit;
  reg [DataW-1:0] read_value;
  wire in_shadow;
  wire write_refused;
  wire [DataW-1:0] write_data;

  // register values
  wire commit_pend_q;
  wire [RSF_NUM_PLANES-1:0] plane_mask_sh_q;
  wire [RSF_EPCNT_W-1:0] ep_count_sh_q;
  wire [ModeW-1:0] class_mode_sh_q;
  wire [RSF_D_W-1:0] delay_sh_q;
  wire [TimeHiW-1:0] tb_now_hi_q;
  wire [RSF_INT_W-1:0] int_status_q;
  wire [RSF_INT_W-1:0] int_enable_q;
  // statistics
  wire [RSF_NUM_DROPS*DataW-1:0] drop_count;
  wire [NumTraffic*DataW-1:0] traffic_count;
  wire [NumTraffic-1:0] traffic_event;
  wire [RSF_NUM_DROPS-1:0] drop_load;
  wire [NumTraffic-1:0] traffic_load;

  // write enables
  wire we_int_status;
  wire we_int_enable;

  assign setup = psel & ~penable;
  assign access = psel & penable & ready_q;

  // The core reset leaves its synchronizer two cycles after rst_n rises, so
  // the setup phase of an access started right after reset can be missed. We
  // decode such an access in its access phase instead, at the cost of one or
  // two wait states.
  assign late_setup = psel & penable & ~ready_q & ~cal_pend_q;
  assign request = setup | late_setup;
  assign write_access = access & pwrite & ~slverr_q;

  // address windows
  assign aligned = (paddr[1:0] == 2'b00);
  assign cal_offset = paddr - RSF_REG_CAL_BASE;
  assign in_cal = aligned & (paddr >= RSF_REG_CAL_BASE) & (cal_offset < CalSpan);
  assign drop_offset = paddr - RSF_REG_DROP_BASE;
  assign traffic_offset = paddr - RSF_REG_TX_CELLS_BASE;
  assign in_drop = aligned & (paddr >= RSF_REG_DROP_BASE) & (drop_offset < DropSpan);
  assign in_traffic = aligned & (paddr >= RSF_REG_TX_CELLS_BASE) & (traffic_offset < TrafficSpan);
  assign drop_index = drop_offset[2+:DropIndexW];
  assign traffic_index = traffic_offset[2+:TrafficIndexW];

  // A write without all four strobes, or to a shadow while a commit is
  // pending, is refused with pslverr. The decision is kept from the setup
  // phase, so a boundary between the phases cannot change it.
  assign in_shadow = (paddr == RSF_REG_PLANE_MASK) | (paddr == RSF_REG_EP_COUNT) |
                     (paddr == RSF_REG_CLASS_MODE) | (paddr == RSF_REG_DELAY);
  assign write_refused = pwrite & (~(&pstrb) | (in_shadow & commit_pend_q));
  assign cal_op = in_cal & ~write_refused;

  // read mux
  always @* begin
    read_hit   = 1'b1;
    read_value = {DataW{1'b0}};
    case (paddr)
      RSF_REG_ID: read_value = RSF_ID_VALUE;
      RSF_REG_CTRL: begin
        read_value[RSF_CTRL_ENABLE] = csr_enable;
        read_value[RSF_CTRL_FAIL_SILENT] = csr_fail_silent;
      end
      RSF_REG_EP_ID: read_value[RSF_EP_W-1:0] = csr_ep_id;
      RSF_REG_STATUS: begin
        read_value[RSF_STATUS_LOCKED] = cal_locked;
        read_value[RSF_STATUS_QUIET] = crd_quiet;
        read_value[RSF_STATUS_FAULT] = sm_fault;
        read_value[RSF_STATUS_COMMIT_PEND] = commit_pend_q;
        read_value[RSF_STATUS_PLANE_UP_HI:RSF_STATUS_PLANE_UP_LO] = spr_plane_up;
        read_value[RSF_STATUS_PLANE_ACT_HI:RSF_STATUS_PLANE_ACT_LO] = spr_plane_active;
      end
      RSF_REG_COMMIT: read_value = {DataW{1'b0}};
      RSF_REG_PLANE_MASK: read_value[RSF_NUM_PLANES-1:0] = plane_mask_sh_q;
      RSF_REG_EP_COUNT: read_value[RSF_EPCNT_W-1:0] = ep_count_sh_q;
      RSF_REG_CLASS_MODE: read_value[ModeW-1:0] = class_mode_sh_q;
      RSF_REG_DELAY: read_value[RSF_D_W-1:0] = delay_sh_q;
      RSF_REG_ACT_PLANE_MASK: read_value[RSF_NUM_PLANES-1:0] = csr_plane_mask;
      RSF_REG_ACT_EP_COUNT: read_value[RSF_EPCNT_W-1:0] = csr_ep_count;
      RSF_REG_ACT_CLASS_MODE: read_value[ModeW-1:0] = csr_class_mode;
      RSF_REG_ACT_DELAY: read_value[RSF_D_W-1:0] = csr_delay;
      RSF_REG_PEER_EN: read_value[RSF_NUM_EP-1:0] = csr_peer_en;
      RSF_REG_KA_PERIOD: read_value[RSF_TMO_W-1:0] = csr_ka_period;
      RSF_REG_KA_TIMEOUT: read_value[RSF_TMO_W-1:0] = csr_ka_timeout;
      RSF_REG_REFRESH: read_value[RSF_TMO_W-1:0] = csr_refresh;
      RSF_REG_QUIET: read_value[RSF_TMO_W-1:0] = csr_quiet;
      RSF_REG_GAP_TIMEOUT: read_value[RSF_TMO_W-1:0] = csr_gap_timeout;
      RSF_REG_SCHED_TIMEOUT: read_value[RSF_TMO_W-1:0] = csr_sched_timeout;
      RSF_REG_SCHED_PART: read_value[RSF_PART_W-1:0] = csr_sched_part;
      RSF_REG_QUANTUM: read_value[QuantumW-1:0] = csr_quantum;
      RSF_REG_DRAIN_RATE: read_value[RSF_TMO_W-1:0] = csr_drain_rate;
      RSF_REG_VOQ_CAP: read_value[RSF_VOQ_CNT_W-1:0] = csr_voq_cap;
      RSF_REG_TV_PERIOD: read_value[RSF_TMO_W-1:0] = csr_tv_period;
      RSF_REG_TB_LOAD_LO: read_value = csr_tb_load[DataW-1:0];
      RSF_REG_TB_LOAD_HI: read_value[TimeHiW-1:0] = csr_tb_load[RSF_TIME_W-1:DataW];
      RSF_REG_TB_CTRL: read_value[RSF_TB_CTRL_ARM] = csr_tb_arm;
      RSF_REG_TB_NOW_LO: read_value = cal_time[DataW-1:0];
      RSF_REG_TB_NOW_HI: read_value[TimeHiW-1:0] = tb_now_hi_q;
      RSF_REG_CAL_CTRL: read_value[RSF_CAL_CTRL_ARM] = csr_cal_swap_arm;
      RSF_REG_CAL_STATUS: read_value[CalStatusBank] = cal_bank;
      RSF_REG_INT_STATUS: read_value[RSF_INT_W-1:0] = int_status_q;
      RSF_REG_INT_ENABLE: read_value[RSF_INT_W-1:0] = int_enable_q;
      RSF_REG_FAULT_STATUS_LO: read_value = sm_fault_status[DataW-1:0];
      RSF_REG_FAULT_STATUS_HI: read_value[FaultHiW-1:0] = sm_fault_status[StatusW-1:DataW];
      default: begin
        if (in_drop) begin
          read_value = drop_count[drop_index*DataW+:DataW];
        end else if (in_traffic) begin
          read_value = traffic_count[traffic_index*DataW+:DataW];
        end else begin
          read_hit = in_cal;
        end
      end
    endcase
  end

  assign write_data = pwdata;

  assign we_int_status = write_access & (paddr == RSF_REG_INT_STATUS);
  assign we_int_enable = write_access & (paddr == RSF_REG_INT_ENABLE);

  // APB handshake
  always @* begin
    ready_d = ready_q;
    slverr_d = slverr_q;
    cal_pend_d = cal_pend_q;
    prdata_d = prdata_q;
    if (request) begin
      ready_d = ~cal_op;
      slverr_d = ~read_hit | write_refused;
      cal_pend_d = cal_op;
      prdata_d = (pwrite | in_cal) ? {DataW{1'b0}} : read_value;
    end else if (access) begin
      ready_d  = 1'b0;
      slverr_d = 1'b0;
    end else if (cal_pend_q & cal_rd_ready) begin
      ready_d = 1'b1;
      cal_pend_d = 1'b0;
      if (!cal_write_q) begin
        prdata_d = {{(DataW - RSF_CAL_ENTRY_W) {1'b0}}, cal_rd_data};
      end
    end
  end

  rsf_preg #(
      .WIDTH(3)
  ) u_apb_state (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (1'b1),
      .d    ({ready_d, slverr_d, cal_pend_d}),
      .q    ({ready_q, slverr_q, cal_pend_q}),
      .err  (reg_err[0])
  );

  rsf_preg #(
      .WIDTH(1 + RSF_CAL_AW - 1 + RSF_CAL_ENTRY_W)
  ) u_cal_request (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (request),
      .d    ({pwrite, paddr[RSF_CAL_AW:2], pwdata[RSF_CAL_ENTRY_W-1:0]}),
      .q    ({cal_write_q, cal_addr_q, cal_wdata_q}),
      .err  (reg_err[1])
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata_q <= {DataW{1'b0}};
    end else begin
      prdata_q <= prdata_d;
    end
  end

  assign prdata = prdata_q;
  assign pready = ready_q;
  assign pslverr = slverr_q & ready_q;

  assign csr_cal_wr_valid = cal_pend_q & cal_write_q;
  assign csr_cal_rd_valid = cal_pend_q & ~cal_write_q;
  assign csr_cal_addr = cal_addr_q;
  assign csr_cal_wr_data = cal_wdata_q;

  // configuration registers
  rsf_csr_cfg u_cfg (
      .clk              (clk),
      .rst_n            (rst_n),
      .lat              (sm_latent),
      .write_access     (write_access),
      .paddr            (paddr),
      .write_data       (write_data),
      .cal_sf_start     (cal_sf_start),
      .cal_tb_loaded    (cal_tb_loaded),
      .cal_swapped      (cal_swapped),
      .csr_enable       (csr_enable),
      .csr_fail_silent  (csr_fail_silent),
      .csr_ep_id        (csr_ep_id),
      .csr_plane_mask   (csr_plane_mask),
      .csr_ep_count     (csr_ep_count),
      .csr_class_mode   (csr_class_mode),
      .csr_delay        (csr_delay),
      .csr_peer_en      (csr_peer_en),
      .csr_ka_period    (csr_ka_period),
      .csr_ka_timeout   (csr_ka_timeout),
      .csr_refresh      (csr_refresh),
      .csr_quiet        (csr_quiet),
      .csr_gap_timeout  (csr_gap_timeout),
      .csr_sched_timeout(csr_sched_timeout),
      .csr_sched_part   (csr_sched_part),
      .csr_quantum      (csr_quantum),
      .csr_drain_rate   (csr_drain_rate),
      .csr_voq_cap      (csr_voq_cap),
      .csr_tv_period    (csr_tv_period),
      .csr_tb_load      (csr_tb_load),
      .csr_tb_arm       (csr_tb_arm),
      .csr_cal_swap_arm (csr_cal_swap_arm),
      .commit_pend      (commit_pend_q),
      .plane_mask_sh    (plane_mask_sh_q),
      .ep_count_sh      (ep_count_sh_q),
      .class_mode_sh    (class_mode_sh_q),
      .delay_sh         (delay_sh_q),
      .err              (reg_err[3])
  );

  // Reading TB_NOW_LO keeps the upper timebase bits of the same cycle for a
  // following TB_NOW_HI read.
  rsf_preg #(
      .WIDTH(TimeHiW)
  ) u_tb_now_hi (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (sm_latent),
      .en   (request & ~pwrite & (paddr == RSF_REG_TB_NOW_LO)),
      .d    (cal_time[RSF_TIME_W-1:DataW]),
      .q    (tb_now_hi_q),
      .err  (reg_err[2])
  );


  // interrupts
  rsf_csr_irq u_irq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lat                 (sm_latent),
      .drop_evt            (drop_evt),
      .ecc_corr_evt        (ecc_corr_evt),
      .spr_plane_up        (spr_plane_up),
      .cal_pulse_offgrid   (cal_pulse_offgrid),
      .cal_pulse_missing   (cal_pulse_missing),
      .cal_tb_loaded       (cal_tb_loaded),
      .cal_swapped         (cal_swapped),
      .crd_peer_restart_evt(crd_peer_restart_evt),
      .sm_fault            (sm_fault),
      .status_clear        ({RSF_INT_W{we_int_status}} & write_data[RSF_INT_W-1:0]),
      .enable_we           (we_int_enable),
      .enable_d            (write_data[RSF_INT_W-1:0]),
      .int_status          (int_status_q),
      .int_enable          (int_enable_q),
      .irq                 (irq),
      .err                 (reg_err[4])
  );

  // statistics counters
  assign traffic_event[TrafficTxCells+:RSF_NUM_PLANES] = spr_tx_cell_evt;
  assign traffic_event[TrafficRxCells+:RSF_NUM_PLANES] = spr_rx_cell_evt;
  assign traffic_event[TrafficTxCtrl] = spr_tx_ctl_evt;
  assign traffic_event[TrafficRxCtrl] = spr_rx_ctl_evt;
  assign traffic_event[TrafficEccCorr] = ecc_corr_evt;
  assign traffic_event[TrafficResync] = crd_resync_evt;
  assign traffic_event[TrafficPktsIn] = ing_pkt_in_evt;
  assign traffic_event[TrafficPktsOut] = rsm_pkt_out_evt;

  genvar index;
  generate
    for (index = 0; index < RSF_NUM_DROPS; index = index + 1) begin : g_drop_load
      assign drop_load[index] = write_access & in_drop & (drop_index == index);
    end
    for (index = 0; index < NumTraffic; index = index + 1) begin : g_traffic_load
      assign traffic_load[index] = write_access & in_traffic & (traffic_index == index);
    end
  endgenerate

  rsf_csr_cnt #(
      .NUM  (RSF_NUM_DROPS),
      .CNT_W(DataW)
  ) u_drop_cnt (
      .clk        (clk),
      .rst_n      (rst_n),
      .event_in   (drop_evt),
      .event_twice(drop_twice),
      .load       (drop_load),
      .load_value (write_data),
      .count      (drop_count)
  );

  rsf_csr_cnt #(
      .NUM  (NumTraffic),
      .CNT_W(DataW)
  ) u_traffic_cnt (
      .clk        (clk),
      .rst_n      (rst_n),
      .event_in   (traffic_event),
      .event_twice({NumTraffic{1'b0}}),
      .load       (traffic_load),
      .load_value (write_data),
      .count      (traffic_count)
  );

  // checker flags
  assign csr_chk = {{(RSF_CHK_W - 1) {1'b0}}, |reg_err} << RSF_CHK_PARITY;

endmodule
