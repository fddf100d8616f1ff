// Configuration registers of rsf_csr: direct, shadowed and the two arms.
// Writes come from the APB access phase with the full word. The shadow
// modes are copied to their active registers in the cycle after the first
// superframe start that follows a commit, and each arm holds until the
// calendar reports that it was taken.
module rsf_csr_cfg (
    clk,
    rst_n,
    lat,
    write_access,
    paddr,
    write_data,
    cal_sf_start,
    cal_tb_loaded,
    cal_swapped,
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
    csr_cal_swap_arm,
    commit_pend,
    plane_mask_sh,
    ep_count_sh,
    class_mode_sh,
    delay_sh,
    err
);

  // The shared include files hold constants for every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  `include "rsf_regs.vh"
  `include "rsf_drop.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DataW = 32;
  localparam integer TimeHiW = RSF_TIME_W - DataW;
  localparam integer QuantumW = RSF_NUM_CLASSES * RSF_QUANTUM_W;
  localparam integer ModeW = RSF_NUM_CLASSES * RSF_MODE_W;
  localparam integer NumErr = 26;

  localparam [RSF_D_W-1:0] DelayMin = RSF_D_MIN[RSF_D_W-1:0];
  localparam [RSF_D_W-1:0] DelayMax = RSF_D_MAX[RSF_D_W-1:0];
  localparam [RSF_PART_W-1:0] PartMax = RSF_PART_MAX[RSF_PART_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire lat;
  input wire write_access;
  input wire [RSF_APB_AW-1:0] paddr;
  input wire [DataW-1:0] write_data;
  input wire cal_sf_start;
  input wire cal_tb_loaded;
  input wire cal_swapped;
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
  output wire csr_cal_swap_arm;
  output wire commit_pend;
  output wire [RSF_NUM_PLANES-1:0] plane_mask_sh;
  output wire [RSF_EPCNT_W-1:0] ep_count_sh;
  output wire [ModeW-1:0] class_mode_sh;
  output wire [RSF_D_W-1:0] delay_sh;
  output wire err;

  wire [NumErr-1:0] reg_err;

  // register values
  wire enable_q;
  wire fail_silent_q;
  wire [RSF_EP_W-1:0] ep_id_q;
  wire commit_pend_q;
  wire [RSF_NUM_PLANES-1:0] plane_mask_sh_q;
  wire [RSF_EPCNT_W-1:0] ep_count_sh_q;
  wire [ModeW-1:0] class_mode_sh_q;
  wire [RSF_D_W-1:0] delay_sh_q;
  wire [RSF_D_W-1:0] delay_clamped;
  wire [RSF_PART_W-1:0] part_clamped;
  wire apply_shadow;
  wire [DataW-1:0] tb_load_lo_q;
  wire [TimeHiW-1:0] tb_load_hi_q;
  wire [1:0] arm_set;
  wire [1:0] arm_taken;
  wire [1:0] arm_q;

  // write enables
  wire we_ctrl;
  wire we_ep_id;
  wire we_commit;
  wire we_plane_mask;
  wire we_ep_count;
  wire we_class_mode;
  wire we_delay;
  wire we_peer_en;
  wire we_ka_period;
  wire we_ka_timeout;
  wire we_refresh;
  wire we_quiet;
  wire we_gap_timeout;
  wire we_sched_timeout;
  wire we_sched_part;
  wire we_quantum;
  wire we_drain_rate;
  wire we_voq_cap;
  wire we_tv_period;
  wire we_tb_load_lo;
  wire we_tb_load_hi;
  wire we_tb_ctrl;
  wire we_cal_ctrl;

  // write decode
  assign we_ctrl = write_access & (paddr == RSF_REG_CTRL);
  assign we_ep_id = write_access & (paddr == RSF_REG_EP_ID);
  assign we_commit = write_access & (paddr == RSF_REG_COMMIT);
  assign we_plane_mask = write_access & (paddr == RSF_REG_PLANE_MASK);
  assign we_ep_count = write_access & (paddr == RSF_REG_EP_COUNT);
  assign we_class_mode = write_access & (paddr == RSF_REG_CLASS_MODE);
  assign we_delay = write_access & (paddr == RSF_REG_DELAY);
  assign we_peer_en = write_access & (paddr == RSF_REG_PEER_EN);
  assign we_ka_period = write_access & (paddr == RSF_REG_KA_PERIOD);
  assign we_ka_timeout = write_access & (paddr == RSF_REG_KA_TIMEOUT);
  assign we_refresh = write_access & (paddr == RSF_REG_REFRESH);
  assign we_quiet = write_access & (paddr == RSF_REG_QUIET);
  assign we_gap_timeout = write_access & (paddr == RSF_REG_GAP_TIMEOUT);
  assign we_sched_timeout = write_access & (paddr == RSF_REG_SCHED_TIMEOUT);
  assign we_sched_part = write_access & (paddr == RSF_REG_SCHED_PART);
  assign we_quantum = write_access & (paddr == RSF_REG_QUANTUM);
  assign we_drain_rate = write_access & (paddr == RSF_REG_DRAIN_RATE);
  assign we_voq_cap = write_access & (paddr == RSF_REG_VOQ_CAP);
  assign we_tv_period = write_access & (paddr == RSF_REG_TV_PERIOD);
  assign we_tb_load_lo = write_access & (paddr == RSF_REG_TB_LOAD_LO);
  assign we_tb_load_hi = write_access & (paddr == RSF_REG_TB_LOAD_HI);
  assign we_tb_ctrl = write_access & (paddr == RSF_REG_TB_CTRL);
  assign we_cal_ctrl = write_access & (paddr == RSF_REG_CAL_CTRL);

  // control
  rsf_preg #(
      .WIDTH(2),
      .RESET_VALUE(2'b10)
  ) u_ctrl (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (we_ctrl),
      .d    ({write_data[RSF_CTRL_FAIL_SILENT], write_data[RSF_CTRL_ENABLE]}),
      .q    ({fail_silent_q, enable_q}),
      .err  (reg_err[0])
  );

  assign csr_enable = enable_q;
  assign csr_fail_silent = fail_silent_q;

  rsf_preg #(
      .WIDTH(RSF_EP_W)
  ) u_ep_id (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (we_ep_id),
      .d    (write_data[RSF_EP_W-1:0]),
      .q    (ep_id_q),
      .err  (reg_err[1])
  );

  assign csr_ep_id = ep_id_q;

  // shadowed modes
  // A commit written in the same cycle as a superframe start stays pending
  // for the next boundary, because the set has priority over the clear.
  assign apply_shadow = commit_pend_q & cal_sf_start;

  rsf_preg #(
      .WIDTH(1)
  ) u_commit_pend (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ((we_commit & write_data[0]) | (commit_pend_q & ~cal_sf_start)),
      .q    (commit_pend_q),
      .err  (reg_err[2])
  );

  // D and the scheduled partition are clamped on write to keep them legal.
  assign delay_clamped = (write_data < RSF_D_MIN) ? DelayMin :
                         (write_data > RSF_D_MAX) ? DelayMax : write_data[RSF_D_W-1:0];
  assign part_clamped = (write_data > RSF_PART_MAX) ? PartMax : write_data[RSF_PART_W-1:0];

  rsf_preg #(
      .WIDTH(RSF_NUM_PLANES),
      .RESET_VALUE(RSF_DEF_PLANE_MASK)
  ) u_plane_mask_sh (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (we_plane_mask),
      .d    (write_data[RSF_NUM_PLANES-1:0]),
      .q    (plane_mask_sh_q),
      .err  (reg_err[3])
  );

  rsf_preg #(
      .WIDTH(RSF_EPCNT_W),
      .RESET_VALUE(RSF_DEF_EP_COUNT)
  ) u_ep_count_sh (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (we_ep_count),
      .d    (write_data[RSF_EPCNT_W-1:0]),
      .q    (ep_count_sh_q),
      .err  (reg_err[4])
  );

  rsf_preg #(
      .WIDTH(ModeW),
      .RESET_VALUE(RSF_DEF_CLASS_MODE)
  ) u_class_mode_sh (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (we_class_mode),
      .d    (write_data[ModeW-1:0]),
      .q    (class_mode_sh_q),
      .err  (reg_err[5])
  );

  rsf_preg #(
      .WIDTH(RSF_D_W),
      .RESET_VALUE(RSF_DEF_DELAY)
  ) u_delay_sh (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (we_delay),
      .d    (delay_clamped),
      .q    (delay_sh_q),
      .err  (reg_err[6])
  );

  rsf_preg #(
      .WIDTH(RSF_NUM_PLANES),
      .RESET_VALUE(RSF_DEF_PLANE_MASK)
  ) u_plane_mask (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (apply_shadow),
      .d    (plane_mask_sh_q),
      .q    (csr_plane_mask),
      .err  (reg_err[7])
  );

  rsf_preg #(
      .WIDTH(RSF_EPCNT_W),
      .RESET_VALUE(RSF_DEF_EP_COUNT)
  ) u_ep_count (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (apply_shadow),
      .d    (ep_count_sh_q),
      .q    (csr_ep_count),
      .err  (reg_err[8])
  );

  rsf_preg #(
      .WIDTH(ModeW),
      .RESET_VALUE(RSF_DEF_CLASS_MODE)
  ) u_class_mode (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (apply_shadow),
      .d    (class_mode_sh_q),
      .q    (csr_class_mode),
      .err  (reg_err[9])
  );

  rsf_preg #(
      .WIDTH(RSF_D_W),
      .RESET_VALUE(RSF_DEF_DELAY)
  ) u_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (apply_shadow),
      .d    (delay_sh_q),
      .q    (csr_delay),
      .err  (reg_err[10])
  );

  // direct configuration
  rsf_preg #(
      .WIDTH(RSF_NUM_EP),
      .RESET_VALUE(RSF_DEF_PEER_EN)
  ) u_peer_en (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (we_peer_en),
      .d    (write_data[RSF_NUM_EP-1:0]),
      .q    (csr_peer_en),
      .err  (reg_err[11])
  );

  rsf_preg #(
      .WIDTH(RSF_TMO_W),
      .RESET_VALUE(RSF_DEF_KA_PERIOD)
  ) u_ka_period (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (we_ka_period),
      .d    (write_data[RSF_TMO_W-1:0]),
      .q    (csr_ka_period),
      .err  (reg_err[12])
  );

  rsf_preg #(
      .WIDTH(RSF_TMO_W),
      .RESET_VALUE(RSF_DEF_KA_TIMEOUT)
  ) u_ka_timeout (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (we_ka_timeout),
      .d    (write_data[RSF_TMO_W-1:0]),
      .q    (csr_ka_timeout),
      .err  (reg_err[13])
  );

  rsf_preg #(
      .WIDTH(RSF_TMO_W),
      .RESET_VALUE(RSF_DEF_REFRESH)
  ) u_refresh (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (we_refresh),
      .d    (write_data[RSF_TMO_W-1:0]),
      .q    (csr_refresh),
      .err  (reg_err[14])
  );

  rsf_preg #(
      .WIDTH(RSF_TMO_W),
      .RESET_VALUE(RSF_DEF_QUIET)
  ) u_quiet (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (we_quiet),
      .d    (write_data[RSF_TMO_W-1:0]),
      .q    (csr_quiet),
      .err  (reg_err[15])
  );

  rsf_preg #(
      .WIDTH(RSF_TMO_W),
      .RESET_VALUE(RSF_DEF_GAP_TIMEOUT)
  ) u_gap_timeout (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (we_gap_timeout),
      .d    (write_data[RSF_TMO_W-1:0]),
      .q    (csr_gap_timeout),
      .err  (reg_err[16])
  );

  rsf_preg #(
      .WIDTH(RSF_TMO_W),
      .RESET_VALUE(RSF_DEF_SCHED_TIMEOUT)
  ) u_sched_timeout (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (we_sched_timeout),
      .d    (write_data[RSF_TMO_W-1:0]),
      .q    (csr_sched_timeout),
      .err  (reg_err[17])
  );

  rsf_preg #(
      .WIDTH(RSF_PART_W),
      .RESET_VALUE(RSF_DEF_SCHED_PART)
  ) u_sched_part (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (we_sched_part),
      .d    (part_clamped),
      .q    (csr_sched_part),
      .err  (reg_err[18])
  );

  rsf_preg #(
      .WIDTH(QuantumW),
      .RESET_VALUE(RSF_DEF_QUANTUM)
  ) u_quantum (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (we_quantum),
      .d    (write_data[QuantumW-1:0]),
      .q    (csr_quantum),
      .err  (reg_err[19])
  );

  rsf_preg #(
      .WIDTH(RSF_TMO_W),
      .RESET_VALUE(RSF_DEF_DRAIN_RATE)
  ) u_drain_rate (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (we_drain_rate),
      .d    (write_data[RSF_TMO_W-1:0]),
      .q    (csr_drain_rate),
      .err  (reg_err[20])
  );

  rsf_preg #(
      .WIDTH(RSF_VOQ_CNT_W),
      .RESET_VALUE(RSF_DEF_VOQ_CAP)
  ) u_voq_cap (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (we_voq_cap),
      .d    (write_data[RSF_VOQ_CNT_W-1:0]),
      .q    (csr_voq_cap),
      .err  (reg_err[21])
  );

  rsf_preg #(
      .WIDTH(RSF_TMO_W),
      .RESET_VALUE(RSF_DEF_TV_PERIOD)
  ) u_tv_period (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (we_tv_period),
      .d    (write_data[RSF_TMO_W-1:0]),
      .q    (csr_tv_period),
      .err  (reg_err[22])
  );

  // timebase load value
  rsf_preg #(
      .WIDTH(DataW)
  ) u_tb_load_lo (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (we_tb_load_lo),
      .d    (write_data),
      .q    (tb_load_lo_q),
      .err  (reg_err[23])
  );

  rsf_preg #(
      .WIDTH(TimeHiW)
  ) u_tb_load_hi (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (we_tb_load_hi),
      .d    (write_data[TimeHiW-1:0]),
      .q    (tb_load_hi_q),
      .err  (reg_err[24])
  );

  assign csr_tb_load = {tb_load_hi_q, tb_load_lo_q};

  // timebase and swap arms
  // An arm written in the cycle of the load or swap it would cancel stays
  // set and waits for the next pulse or boundary.
  assign arm_set = {
    we_tb_ctrl & write_data[RSF_TB_CTRL_ARM], we_cal_ctrl & write_data[RSF_CAL_CTRL_ARM]
  };
  assign arm_taken = {cal_tb_loaded, cal_swapped};

  rsf_preg #(
      .WIDTH(2)
  ) u_arm (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (arm_set | (arm_q & ~arm_taken)),
      .q    (arm_q),
      .err  (reg_err[25])
  );

  assign csr_tb_arm = arm_q[1];
  assign csr_cal_swap_arm = arm_q[0];

  // readback of the shadows
  assign commit_pend = commit_pend_q;
  assign plane_mask_sh = plane_mask_sh_q;
  assign ep_count_sh = ep_count_sh_q;
  assign class_mode_sh = class_mode_sh_q;
  assign delay_sh = delay_sh_q;
  assign err = |reg_err;

endmodule
