// Resequencing memory and its metadata.
// Both RAMs are shared in a fixed order: a scheduled read first, then the
// cell write, then a read for rsf_rsm (cell memory) or for the release check
// (metadata). Read words are registered before their SECDED decoders, and
// the metadata word is also checked straight off the macro, so an
// uncorrectable error reaches the fault output within two cycles.
module rsf_rob_mem (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         lat,
    input  wire         rel_valid,
    input  wire [  8:0] rel_addr,
    input  wire         w_go,
    input  wire [  8:0] w_addr,
    input  wire [ 63:0] w_hdr,
    input  wire [511:0] w_data,
    input  wire         rd_take,
    input  wire [  8:0] rd_addr,
    input  wire         check_read,
    input  wire [  8:0] check_addr,
    input  wire         check_load,
    output wire         rd_valid,
    output wire         sched_valid,
    output wire [511:0] cell_data,
    output wire         cell_single,
    output wire         cell_double,
    output wire [ 11:0] meta_seq,
    output wire [  5:0] meta_win,
    output wire         meta_sop,
    output wire         meta_eop,
    output wire [  5:0] meta_size,
    output wire         meta_sched,
    output wire         meta_single,
    output wire         meta_bad,
    output wire         meta_flag_q,
    output wire [  1:0] err
);

  // Shared constants, most of them belong to other units
  /* verilator lint_off UNUSEDPARAM */
  `include "rsf_params.vh"
  `include "rsf_cell.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CheckW = RSF_ECC_LANES * 8;

  // Metadata word, a shortened (64,56) code of the (72,64) SECDED
  localparam integer MetaDataW = 56;
  localparam integer MetaSeqLo = 0;
  localparam integer MetaWinLo = 12;
  localparam integer MetaSop = 18;
  localparam integer MetaEop = 19;
  localparam integer MetaSizeLo = 20;
  localparam integer MetaSched = 26;
  localparam integer MetaTsLo = 27;
  localparam integer MetaUsedW = 51;

  // Cell memory
  wire                         rd_s1_q;
  wire                         rd_s2_q;
  wire                         sched_s1_q;
  wire                         sched_s2_q;
  wire [           CheckW-1:0] cell_check;
  wire [RSF_CELL_ECC_BITS-1:0] cell_rdata;
  reg  [RSF_CELL_ECC_BITS-1:0] cell_raw_q;

  // Metadata
  wire [        MetaDataW-1:0] meta_wdata;
  wire [                  7:0] meta_wcheck;
  wire                         meta_en;
  wire [       RSF_ROB_AW-1:0] meta_addr;
  wire [                 63:0] meta_rdata;
  reg  [                 63:0] meta_raw_q;
  wire [                 63:0] meta_fixed;
  wire [                 63:0] meta_early_unused;
  wire                         meta_double;
  wire                         meta_early_single_unused;
  wire                         meta_early_double;

  // Cell memory
  rsf_secded_enc_w #(
      .LANES(RSF_ECC_LANES)
  ) u_cell_enc (
      .data (w_data),
      .lat  (lat),
      .check(cell_check)
  );

  rsf_ram_sp #(
      .DEPTH (RSF_ROB_CELLS),
      .WIDTH (RSF_CELL_ECC_BITS),
      .ADDR_W(RSF_ROB_AW)
  ) u_cell_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (rel_valid | w_go | rd_take),
      .we   (w_go),
      .addr (rel_valid ? rel_addr : w_go ? w_addr : rd_addr),
      .wdata({cell_check, w_data}),
      .rdata(cell_rdata)
  );

  rsf_preg #(
      .WIDTH(4)
  ) u_rd_stage (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ({rd_s1_q, rd_take, sched_s1_q, rel_valid}),
      .q    ({rd_s2_q, rd_s1_q, sched_s2_q, sched_s1_q}),
      .err  (err[0])
  );

  // The raw words load in every cycle without an enable, because the
  // decoded data and flags are only used in the cycle after a read.
  always @(posedge clk) begin
    cell_raw_q <= cell_rdata;
  end

  rsf_secded_dec_w #(
      .LANES(RSF_ECC_LANES)
  ) u_cell_dec (
      .data      (cell_raw_q[RSF_CELL_BITS-1:0]),
      .check     (cell_raw_q[RSF_CELL_ECC_BITS-1:RSF_CELL_BITS]),
      .data_out  (cell_data),
      .err_single(cell_single),
      .err_double(cell_double)
  );

  assign rd_valid = rd_s2_q;
  assign sched_valid = sched_s2_q;

  // Metadata
  assign meta_wdata[MetaSeqLo+:RSF_SEQ_W] = w_hdr[RSF_HDR_SEQ_HI:RSF_HDR_SEQ_LO];
  assign meta_wdata[MetaWinLo+:RSF_WIN_W] = w_hdr[RSF_HDR_SRC_HI:RSF_HDR_CLASS_LO];
  assign meta_wdata[MetaSop] = w_hdr[RSF_HDR_SOP];
  assign meta_wdata[MetaEop] = w_hdr[RSF_HDR_EOP];
  assign meta_wdata[MetaSizeLo+:RSF_SIZE_W] = w_hdr[RSF_HDR_SIZE_HI:RSF_HDR_SIZE_LO];
  assign meta_wdata[MetaSched] = w_hdr[RSF_HDR_KIND_HI:RSF_HDR_KIND_LO] == RSF_KIND_SCHED;
  assign meta_wdata[MetaTsLo+:RSF_TS_W] = w_hdr[RSF_HDR_TS_HI:RSF_HDR_TS_LO];
  assign meta_wdata[MetaDataW-1:MetaUsedW] = {(MetaDataW - MetaUsedW) {1'b0}};

  rsf_secded_enc u_meta_enc (
      .data ({8'd0, meta_wdata}),
      .lat  (lat),
      .check(meta_wcheck)
  );

  assign meta_en   = rel_valid | w_go | check_read;
  assign meta_addr = rel_valid ? rel_addr : w_go ? w_addr : check_addr;

  rsf_ram_sp #(
      .DEPTH (RSF_ROB_CELLS),
      .WIDTH (64),
      .ADDR_W(RSF_ROB_AW)
  ) u_meta_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (meta_en),
      .we   (w_go),
      .addr (meta_addr),
      .wdata({meta_wcheck, meta_wdata}),
      .rdata(meta_rdata)
  );

  // uncorrectable check on the raw macro output
  rsf_secded_dec u_meta_early (
      .data      ({8'd0, meta_rdata[MetaDataW-1:0]}),
      .check     (meta_rdata[63:MetaDataW]),
      .data_out  (meta_early_unused),
      .err_single(meta_early_single_unused),
      .err_double(meta_early_double)
  );

  rsf_preg #(
      .WIDTH(1)
  ) u_meta_flag (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    ((check_load | sched_s1_q) & (meta_early_double | (|meta_early_unused[63:MetaDataW]))),
      .q    (meta_flag_q),
      .err  (err[1])
  );

  always @(posedge clk) begin
    meta_raw_q <= meta_rdata;
  end

  rsf_secded_dec u_meta_dec (
      .data      ({8'd0, meta_raw_q[MetaDataW-1:0]}),
      .check     (meta_raw_q[63:MetaDataW]),
      .data_out  (meta_fixed),
      .err_single(meta_single),
      .err_double(meta_double)
  );

  assign meta_bad   = meta_double | (|meta_fixed[63:MetaDataW]);
  assign meta_seq   = meta_fixed[MetaSeqLo+:RSF_SEQ_W];
  assign meta_win   = meta_fixed[MetaWinLo+:RSF_WIN_W];
  assign meta_sop   = meta_fixed[MetaSop];
  assign meta_eop   = meta_fixed[MetaEop];
  assign meta_size  = meta_fixed[MetaSizeLo+:RSF_SIZE_W];
  assign meta_sched = meta_fixed[MetaSched];

  // The early decoder only flags, and the stamp is not read back
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_mem = ^{
    meta_early_single_unused,
    meta_early_unused[MetaDataW-1:0],
    meta_fixed[MetaDataW-1:MetaTsLo]
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
