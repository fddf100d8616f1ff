// Single-port RAM wrapper.
// A read (en and not we) presents rdata in the next cycle, and rdata holds
// until the next read. The behavioral model is used by default, and
// RSF_SRAM_MACROS selects a tiling of the IHP SG13G2 single-port macros.
// Under that define, tables of at most 4,096 bits without a tiling stay in
// flops and larger ones fail elaboration.
module rsf_ram_sp #(
    parameter integer DEPTH  = 512,
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = 9
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

`ifndef RSF_SRAM_MACROS

  reg [WIDTH-1:0] mem_q[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;

  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem_q[addr] <= wdata;
      end else begin
        rdata_q <= mem_q[addr];
      end
    end
  end

  assign rdata = rdata_q;

`else

  localparam integer FLOP_BITS = 1024;
  localparam integer FLOP_LIMIT = 4096;
  localparam integer TILE64_W = 64;
  localparam integer BANK_ADDR_W_8K = 12;

  // macro shape of every supported size
  localparam WIDE_64 = (DEPTH == 2048 || DEPTH == 512) && (WIDTH % TILE64_W == 0);
  localparam SPLIT_8K = (DEPTH == 8192) && (WIDTH == 8);
  localparam SUPPORTED = WIDE_64 || SPLIT_8K || (DEPTH == 4096 && WIDTH == 16);
  localparam integer MACRO_W = WIDE_64 ? TILE64_W : WIDTH;
  localparam integer MACRO_DEPTH = SPLIT_8K ? DEPTH / 2 : DEPTH;
  localparam integer MACRO_ADDR_W = SPLIT_8K ? BANK_ADDR_W_8K : ADDR_W;
  localparam integer TILES = WIDTH / MACRO_W;
  localparam integer BANKS = DEPTH / MACRO_DEPTH;
  localparam FLOPS = (DEPTH * WIDTH <= FLOP_BITS) || (!SUPPORTED && DEPTH * WIDTH <= FLOP_LIMIT);

  wire read_en;
  wire write_en;

  assign read_en  = en & ~we;
  assign write_en = en & we;

  genvar bank;
  genvar tile;
  generate
    if (FLOPS) begin : g_flops
      reg [WIDTH-1:0] mem_q[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (write_en) begin
          mem_q[addr] <= wdata;
        end
        if (read_en) begin
          rdata_q <= mem_q[addr];
        end
      end

      assign rdata = rdata_q;
    end else if (!SUPPORTED) begin : g_no_mapping
      rsf_ram_sp_size_has_no_macro_mapping u_error ();
    end else begin : g_macro
      wire [WIDTH-1:0] bank_rdata[0:BANKS-1];

      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        wire bank_sel;

        if (BANKS == 1) begin : g_single
          assign bank_sel = 1'b1;
        end else begin : g_split
          assign bank_sel = (addr[ADDR_W-1:MACRO_ADDR_W] == bank);
        end

        for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
          wire                    macro_en;
          wire                    macro_write;
          wire                    macro_read;
          wire [MACRO_ADDR_W-1:0] macro_addr;
          wire [     MACRO_W-1:0] macro_wdata;
          wire [     MACRO_W-1:0] macro_rdata;

          assign macro_en    = en & bank_sel;
          assign macro_write = write_en & bank_sel;
          assign macro_read  = read_en & bank_sel;
          assign macro_addr  = addr[MACRO_ADDR_W-1:0];
          assign macro_wdata = wdata[tile*MACRO_W+:MACRO_W];
          assign bank_rdata[bank][tile*MACRO_W+:MACRO_W] = macro_rdata;

          // one instance per macro cell, the connections differ only in the cell name
          if (MACRO_DEPTH == 2048) begin : g_2048x64
            RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (macro_en),
                .A_WEN      (macro_write),
                .A_REN      (macro_read),
                .A_ADDR     (macro_addr),
                .A_DIN      (macro_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (macro_rdata),
                .A_BM       ({MACRO_W{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                .A_BIST_DIN ({MACRO_W{1'b0}}),
                .A_BIST_BM  ({MACRO_W{1'b0}})
            );
          end else if (MACRO_DEPTH == 512) begin : g_512x64
            RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (macro_en),
                .A_WEN      (macro_write),
                .A_REN      (macro_read),
                .A_ADDR     (macro_addr),
                .A_DIN      (macro_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (macro_rdata),
                .A_BM       ({MACRO_W{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                .A_BIST_DIN ({MACRO_W{1'b0}}),
                .A_BIST_BM  ({MACRO_W{1'b0}})
            );
          end else if (MACRO_W == 16) begin : g_4096x16
            RM_IHPSG13_1P_4096x16_c3_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (macro_en),
                .A_WEN      (macro_write),
                .A_REN      (macro_read),
                .A_ADDR     (macro_addr),
                .A_DIN      (macro_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (macro_rdata),
                .A_BM       ({MACRO_W{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                .A_BIST_DIN ({MACRO_W{1'b0}}),
                .A_BIST_BM  ({MACRO_W{1'b0}})
            );
          end else begin : g_4096x8
            RM_IHPSG13_1P_4096x8_c3_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (macro_en),
                .A_WEN      (macro_write),
                .A_REN      (macro_read),
                .A_ADDR     (macro_addr),
                .A_DIN      (macro_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (macro_rdata),
                .A_BM       ({MACRO_W{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                .A_BIST_DIN ({MACRO_W{1'b0}}),
                .A_BIST_BM  ({MACRO_W{1'b0}})
            );
          end
        end
      end

      // The bank of the last read picks the output, so rdata holds across
      // writes like the macro itself.
      if (BANKS == 1) begin : g_single_out
        assign rdata = bank_rdata[0];
      end else begin : g_bank_out
        reg [ADDR_W-MACRO_ADDR_W-1:0] bank_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            bank_q <= {(ADDR_W - MACRO_ADDR_W) {1'b0}};
          end else if (read_en) begin
            bank_q <= addr[ADDR_W-1:MACRO_ADDR_W];
          end
        end

        assign rdata = bank_rdata[bank_q];
      end
    end
  endgenerate

`endif

endmodule
