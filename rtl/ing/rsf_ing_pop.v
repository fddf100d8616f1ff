// Pop path of the ingress buffer. A pop reads the cell buffer at the VOQ
// head in its own cycle, the RAM output is registered before the wide
// SECDED decoder, and the corrected cell leaves three cycles after the pop
// with its place in the packet from the VOQ table.
module rsf_ing_pop (
    clk,
    rst_n,
    lat,
    pop,
    pop_tag,
    pop_head,
    ws_store,
    store_addr,
    ent_data,
    step_sop,
    step_eop,
    step_size,
    link_single,
    link_double,
    cell_single,
    uncorr_now,
    cell_valid,
    cell_tag,
    cell_data,
    cell_sop,
    cell_eop,
    cell_size,
    cell_uncorr,
    err
);

  `include "rsf_params.vh"

  localparam integer CheckW = 8;
  localparam integer CbufCheckW = RSF_ECC_LANES * CheckW;

  input wire clk;
  input wire rst_n;
  input wire lat;

  input wire pop;
  input wire [RSF_PLANE_W-1:0] pop_tag;
  input wire [RSF_CBUF_AW-1:0] pop_head;
  input wire ws_store;
  input wire [RSF_CBUF_AW-1:0] store_addr;
  input wire [RSF_CELL_BITS-1:0] ent_data;
  input wire step_sop;
  input wire step_eop;
  input wire [RSF_SIZE_W-1:0] step_size;
  input wire link_single;
  input wire link_double;

  output wire cell_single;
  output wire uncorr_now;
  output wire cell_valid;
  output wire [RSF_PLANE_W-1:0] cell_tag;
  output wire [RSF_CELL_BITS-1:0] cell_data;
  output wire cell_sop;
  output wire cell_eop;
  output wire [RSF_SIZE_W-1:0] cell_size;
  output wire cell_uncorr;
  output wire err;

  // Cell buffer, pops have the port
  wire [CbufCheckW-1:0] cbuf_check;
  wire [RSF_CELL_ECC_BITS-1:0] cbuf_rdata;

  rsf_secded_enc_w #(
      .LANES(RSF_ECC_LANES)
  ) u_cbuf_enc (
      .data (ent_data),
      .lat  (lat),
      .check(cbuf_check)
  );

  rsf_ram_sp #(
      .DEPTH (RSF_CBUF_CELLS),
      .WIDTH (RSF_CELL_ECC_BITS),
      .ADDR_W(RSF_CBUF_AW)
  ) u_cbuf (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pop | ws_store),
      .we   (!pop),
      .addr (pop ? pop_head : store_addr),
      .wdata({cbuf_check, ent_data}),
      .rdata(cbuf_rdata)
  );

  // Pipeline control, stage 1 to 3
  localparam integer PipeValid = 0;
  localparam integer PipeTagLo = 1;
  localparam integer PipeSop = PipeTagLo + RSF_PLANE_W;
  localparam integer PipeEop = PipeSop + 1;
  localparam integer PipeSizeLo = PipeEop + 1;
  localparam integer PipeSingle = PipeSizeLo + RSF_SIZE_W;
  localparam integer PipeDouble = PipeSingle + 1;
  localparam integer PipeW = PipeDouble + 1;

  wire [PipeW-1:0] pipe_s1_q;
  reg [PipeW-1:0] pipe_s1_d;
  wire [PipeW-1:0] pipe_s2_q;
  reg [PipeW-1:0] pipe_s2_d;
  wire [PipeW-1:0] pipe_s3_q;
  reg [PipeW-1:0] pipe_s3_d;
  wire s1_perr;
  wire s2_perr;
  wire s3_perr;
  wire s1_valid;
  wire s2_valid;

  assign s1_valid = pipe_s1_q[PipeValid];
  assign s2_valid = pipe_s2_q[PipeValid];

  always @* begin
    pipe_s1_d = {PipeW{1'b0}};
    pipe_s1_d[PipeValid] = pop;
    pipe_s1_d[PipeTagLo+:RSF_PLANE_W] = pop_tag;
  end

  // The cell's place in its packet comes from the VOQ table one cycle on
  always @* begin
    pipe_s2_d = pipe_s1_q;
    pipe_s2_d[PipeSop] = step_sop;
    pipe_s2_d[PipeEop] = step_eop;
    pipe_s2_d[PipeSizeLo+:RSF_SIZE_W] = step_size;
    pipe_s2_d[PipeSingle] = s1_valid & link_single;
    pipe_s2_d[PipeDouble] = s1_valid & link_double;
  end

  // Pop, stages 2 and 3
  reg [RSF_CELL_ECC_BITS-1:0] cell_s2_q;
  reg [RSF_CELL_BITS-1:0] cell_s3_q;
  wire [RSF_CELL_BITS-1:0] cell_fixed;
  wire cell_single_raw;
  wire cell_double_raw;
  wire cell_double;

  // RAM output is registered before the wide decoder
  always @(posedge clk) begin
    if (s1_valid) begin
      cell_s2_q <= cbuf_rdata;
    end
  end

  rsf_secded_dec_w #(
      .LANES(RSF_ECC_LANES)
  ) u_cbuf_dec (
      .data      (cell_s2_q[RSF_CELL_BITS-1:0]),
      .check     (cell_s2_q[RSF_CELL_ECC_BITS-1-:CbufCheckW]),
      .data_out  (cell_fixed),
      .err_single(cell_single_raw),
      .err_double(cell_double_raw)
  );

  assign cell_single = s2_valid & cell_single_raw;
  assign cell_double = s2_valid & cell_double_raw;

  always @* begin
    pipe_s3_d = pipe_s2_q;
    pipe_s3_d[PipeSingle] = pipe_s2_q[PipeSingle] | cell_single;
    pipe_s3_d[PipeDouble] = pipe_s2_q[PipeDouble] | cell_double;
  end

  always @(posedge clk) begin
    if (s2_valid) begin
      cell_s3_q <= cell_fixed;
    end
  end

  rsf_preg #(
      .WIDTH(PipeW)
  ) u_pipe_s1 (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (pipe_s1_d),
      .q    (pipe_s1_q),
      .err  (s1_perr)
  );

  rsf_preg #(
      .WIDTH(PipeW)
  ) u_pipe_s2 (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (pipe_s2_d),
      .q    (pipe_s2_q),
      .err  (s2_perr)
  );

  rsf_preg #(
      .WIDTH(PipeW)
  ) u_pipe_s3 (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (pipe_s3_d),
      .q    (pipe_s3_q),
      .err  (s3_perr)
  );

  assign cell_valid  = pipe_s3_q[PipeValid];
  assign cell_tag    = pipe_s3_q[PipeTagLo+:RSF_PLANE_W];
  assign cell_sop    = pipe_s3_q[PipeSop];
  assign cell_eop    = pipe_s3_q[PipeEop];
  assign cell_size   = pipe_s3_q[PipeSizeLo+:RSF_SIZE_W];
  assign cell_uncorr = pipe_s3_q[PipeValid] & pipe_s3_q[PipeDouble];
  assign cell_data   = cell_s3_q;
  assign uncorr_now  = s2_valid & pipe_s3_d[PipeDouble];

  assign err = s1_perr | s2_perr | s3_perr;

endmodule
