// Bound checker for rsf_csr: APB completer timing, arms and shadow copies
module rsf_csr_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [ 3:0] pstrb,
    input logic        pready,
    input logic        pslverr,
    input logic        irq,
    input logic [10:0] int_status_q,
    input logic [10:0] int_enable_q,
    input logic [ 3:0] csr_plane_mask,
    input logic [ 4:0] csr_ep_count,
    input logic [ 7:0] csr_class_mode,
    input logic [12:0] csr_delay,
    input logic [ 8:0] csr_sched_part,
    input logic        csr_tb_arm,
    input logic        csr_cal_wr_valid,
    input logic [11:0] csr_cal_addr,
    input logic [ 7:0] csr_cal_wr_data,
    input logic        csr_cal_rd_valid,
    input logic        csr_cal_swap_arm,
    input logic        cal_sf_start,
    input logic        cal_tb_loaded,
    input logic        cal_swapped,
    input logic        cal_rd_ready
);

  localparam logic [15:0] CalBase = 16'h4000;
  localparam logic [15:0] CalEnd = 16'h8000;

  wire setup = psel && !penable;
  wire cal_access = paddr >= CalBase && paddr < CalEnd && (!pwrite || pstrb == 4'hF);

  // Zero wait states outside the calendar window
  a_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n) setup && !cal_access |=> pready)
  else $error("rsf_csr wait state on a register access");

  a_ready_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("rsf_csr pready outside an access phase");

  a_partial_write_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      setup && pwrite && pstrb != 4'hF |=> pready && pslverr)
  else $error("rsf_csr write with partial strobes not refused");

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("rsf_csr pslverr without pready");

  // Calendar requests are held until the calendar answers
  a_cal_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_cal_wr_valid && !cal_rd_ready |=> csr_cal_wr_valid && $stable(
      {csr_cal_addr, csr_cal_wr_data}
  ))
  else $error("rsf_csr calendar write dropped before ready");

  a_cal_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_cal_rd_valid && !cal_rd_ready |=> csr_cal_rd_valid && $stable(
      csr_cal_addr
  ))
  else $error("rsf_csr calendar read dropped before ready");

  a_cal_request_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_rd_ready |=> !csr_cal_wr_valid && !csr_cal_rd_valid)
  else $error("rsf_csr calendar request held after ready");

  // Arms
  a_tb_arm_held :
  assert property (@(posedge clk) disable iff (!rst_n) csr_tb_arm && !cal_tb_loaded |=> csr_tb_arm)
  else $error("rsf_csr timebase arm dropped before the load");

  a_swap_arm_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_cal_swap_arm && !cal_swapped |=> csr_cal_swap_arm)
  else $error("rsf_csr swap arm dropped before the swap");

  // Active copies move only in the cycle after a superframe start
  a_active_timing :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$stable(
      {csr_plane_mask, csr_ep_count, csr_class_mode, csr_delay}
  ) |-> $past(
      cal_sf_start
  ))
  else $error("rsf_csr active mode changed away from a boundary");

  a_delay_range :
  assert property (@(posedge clk) disable iff (!rst_n) csr_delay >= 13'd256 && csr_delay <= 13'd4096)
  else $error("rsf_csr delay %0d out of range", csr_delay);

  a_part_range :
  assert property (@(posedge clk) disable iff (!rst_n) csr_sched_part <= 9'd384)
  else $error("rsf_csr scheduled partition %0d out of range", csr_sched_part);

  // Interrupt output
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == $past(
      |(int_status_q & int_enable_q)
  ))
  else $error("rsf_csr irq disagrees with status and enable");

endmodule

bind rsf_csr rsf_csr_sva u_csr_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .paddr           (paddr),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .pstrb           (pstrb),
    .pready          (pready),
    .pslverr         (pslverr),
    .irq             (irq),
    .int_status_q    (int_status_q),
    .int_enable_q    (int_enable_q),
    .csr_plane_mask  (csr_plane_mask),
    .csr_ep_count    (csr_ep_count),
    .csr_class_mode  (csr_class_mode),
    .csr_delay       (csr_delay),
    .csr_sched_part  (csr_sched_part),
    .csr_tb_arm      (csr_tb_arm),
    .csr_cal_wr_valid(csr_cal_wr_valid),
    .csr_cal_addr    (csr_cal_addr),
    .csr_cal_wr_data (csr_cal_wr_data),
    .csr_cal_rd_valid(csr_cal_rd_valid),
    .csr_cal_swap_arm(csr_cal_swap_arm),
    .cal_sf_start    (cal_sf_start),
    .cal_tb_loaded   (cal_tb_loaded),
    .cal_swapped     (cal_swapped),
    .cal_rd_ready    (cal_rd_ready)
);
