// Two-port RAM wrapper with two independent read-write ports.
// Reads return data in the next cycle and hold until the next read on that
// port. A read and a write of the same address in one cycle return the old
// word. Writes of one address on both ports in one cycle are illegal.
// RSF_SRAM_MACROS maps 2048x32 onto two IHP SG13G2 1024x32 two-port macros,
// and 64-word tables onto 64x32 two-port macros.
// Tables of at most 4,096 bits stay in flops, as the behavioral model.
module rsf_ram_2p #(
    parameter integer DEPTH  = 2048,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 11
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              a_en,
    input  wire              a_we,
    input  wire [ADDR_W-1:0] a_addr,
    input  wire [ WIDTH-1:0] a_wdata,
    output wire [ WIDTH-1:0] a_rdata,
    input  wire              b_en,
    input  wire              b_we,
    input  wire [ADDR_W-1:0] b_addr,
    input  wire [ WIDTH-1:0] b_wdata,
    output wire [ WIDTH-1:0] b_rdata
);

`ifndef RSF_SRAM_MACROS

  reg [WIDTH-1:0] mem_q[0:DEPTH-1];
  reg [WIDTH-1:0] a_rdata_q;
  reg [WIDTH-1:0] b_rdata_q;

  always @(posedge clk) begin
    if (a_en && a_we) begin
      mem_q[a_addr] <= a_wdata;
    end
    if (b_en && b_we) begin
      mem_q[b_addr] <= b_wdata;
    end
  end

  always @(posedge clk) begin
    if (a_en && !a_we) begin
      a_rdata_q <= mem_q[a_addr];
    end
    if (b_en && !b_we) begin
      b_rdata_q <= mem_q[b_addr];
    end
  end

  assign a_rdata = a_rdata_q;
  assign b_rdata = b_rdata_q;

`else

  localparam integer BANK_ADDR_W = 10;

  wire             a_read_en;
  wire             a_write_en;
  wire             b_read_en;
  wire             b_write_en;
  reg              a_bank_q;
  reg              b_bank_q;
  wire [WIDTH-1:0] a_bank_rdata[0:1];
  wire [WIDTH-1:0] b_bank_rdata[0:1];

  assign a_read_en  = a_en & ~a_we;
  assign a_write_en = a_en & a_we;
  assign b_read_en  = b_en & ~b_we;
  assign b_write_en = b_en & b_we;

  genvar bank;
  generate
    if (DEPTH == 2048 && WIDTH == 32) begin : g_2048x32
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          a_bank_q <= 1'b0;
          b_bank_q <= 1'b0;
        end else begin
          if (a_read_en) begin
            a_bank_q <= a_addr[BANK_ADDR_W];
          end
          if (b_read_en) begin
            b_bank_q <= b_addr[BANK_ADDR_W];
          end
        end
      end
      for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
        wire a_sel;
        wire b_sel;
        assign a_sel = (a_addr[BANK_ADDR_W] == bank);
        assign b_sel = (b_addr[BANK_ADDR_W] == bank);
        RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (a_en & a_sel),
            .A_WEN      (a_write_en & a_sel),
            .A_REN      (a_read_en & a_sel),
            .A_ADDR     (a_addr[BANK_ADDR_W-1:0]),
            .A_DIN      (a_wdata),
            .A_DLY      (1'b1),
            .A_DOUT     (a_bank_rdata[bank]),
            .A_BM       ({WIDTH{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR({BANK_ADDR_W{1'b0}}),
            .A_BIST_DIN ({WIDTH{1'b0}}),
            .A_BIST_BM  ({WIDTH{1'b0}}),
            .B_CLK      (clk),
            .B_MEN      (b_en & b_sel),
            .B_WEN      (b_write_en & b_sel),
            .B_REN      (b_read_en & b_sel),
            .B_ADDR     (b_addr[BANK_ADDR_W-1:0]),
            .B_DIN      (b_wdata),
            .B_DLY      (1'b1),
            .B_DOUT     (b_bank_rdata[bank]),
            .B_BM       ({WIDTH{1'b1}}),
            .B_BIST_CLK (1'b0),
            .B_BIST_EN  (1'b0),
            .B_BIST_MEN (1'b0),
            .B_BIST_WEN (1'b0),
            .B_BIST_REN (1'b0),
            .B_BIST_ADDR({BANK_ADDR_W{1'b0}}),
            .B_BIST_DIN ({WIDTH{1'b0}}),
            .B_BIST_BM  ({WIDTH{1'b0}})
        );
      end
      assign a_rdata = a_bank_rdata[a_bank_q];
      assign b_rdata = b_bank_rdata[b_bank_q];
    end else if (DEPTH == 64) begin : g_64
      // Small tables take 64x32 two-port macros side by side, the top one
      // padded with zeros.
      localparam integer TILES = (WIDTH + 31) / 32;
      wire [TILES*32-1:0] a_wide_wdata;
      wire [TILES*32-1:0] b_wide_wdata;
      wire [TILES*32-1:0] a_wide_rdata;
      wire [TILES*32-1:0] b_wide_rdata;
      assign a_wide_wdata = {{(TILES * 32 - WIDTH) {1'b0}}, a_wdata};
      assign b_wide_wdata = {{(TILES * 32 - WIDTH) {1'b0}}, b_wdata};
      for (bank = 0; bank < TILES; bank = bank + 1) begin : g_tile
        RM_IHPSG13_2P_64x32_c2 u_macro (
            .A_CLK (clk),
            .A_MEN (a_en),
            .A_WEN (a_write_en),
            .A_REN (a_read_en),
            .A_ADDR(a_addr),
            .A_DIN (a_wide_wdata[bank*32+:32]),
            .A_DLY (1'b1),
            .A_DOUT(a_wide_rdata[bank*32+:32]),
            .B_CLK (clk),
            .B_MEN (b_en),
            .B_WEN (b_write_en),
            .B_REN (b_read_en),
            .B_ADDR(b_addr),
            .B_DIN (b_wide_wdata[bank*32+:32]),
            .B_DLY (1'b1),
            .B_DOUT(b_wide_rdata[bank*32+:32])
        );
      end
      assign a_rdata = a_wide_rdata[WIDTH-1:0];
      assign b_rdata = b_wide_rdata[WIDTH-1:0];
    end else if (DEPTH * WIDTH <= 4096) begin : g_flops
      reg [WIDTH-1:0] mem_q[0:DEPTH-1];
      reg [WIDTH-1:0] a_rdata_q;
      reg [WIDTH-1:0] b_rdata_q;

      always @(posedge clk) begin
        if (a_en && a_we) begin
          mem_q[a_addr] <= a_wdata;
        end
        if (b_en && b_we) begin
          mem_q[b_addr] <= b_wdata;
        end
      end

      always @(posedge clk) begin
        if (a_en && !a_we) begin
          a_rdata_q <= mem_q[a_addr];
        end
        if (b_en && !b_we) begin
          b_rdata_q <= mem_q[b_addr];
        end
      end

      assign a_rdata = a_rdata_q;
      assign b_rdata = b_rdata_q;
    end else begin : g_no_mapping
      rsf_ram_2p_size_has_no_macro_mapping u_error ();
    end
  endgenerate

`endif

endmodule
