// Single-port RAM wrapper.
// A read (en and not we) presents rdata in the next cycle, and rdata holds
// until the next read. The behavioral model is used by default, and
// RSF_SRAM_MACROS selects a tiling of the IHP SG13G2 single-port macros.
// A size without a tiling fails elaboration under that define.
module rsf_ram_sp #(
    parameter integer DEPTH  = 512,
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = 9
) (
    input  wire              clk,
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

  localparam integer TILE64_W = 64;
  localparam integer BANK_ADDR_W_8K = 12;

  wire read_en;
  wire write_en;

  assign read_en  = en & ~we;
  assign write_en = en & we;

  genvar tile;
  generate
    if (DEPTH == 2048 && WIDTH % TILE64_W == 0) begin : g_2048x64
      for (tile = 0; tile < WIDTH / TILE64_W; tile = tile + 1) begin : g_tile
        RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (en),
            .A_WEN      (write_en),
            .A_REN      (read_en),
            .A_ADDR     (addr),
            .A_DIN      (wdata[tile*TILE64_W+:TILE64_W]),
            .A_DLY      (1'b1),
            .A_DOUT     (rdata[tile*TILE64_W+:TILE64_W]),
            .A_BM       ({TILE64_W{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR({ADDR_W{1'b0}}),
            .A_BIST_DIN ({TILE64_W{1'b0}}),
            .A_BIST_BM  ({TILE64_W{1'b0}})
        );
      end
    end else if (DEPTH == 512 && WIDTH % TILE64_W == 0) begin : g_512x64
      for (tile = 0; tile < WIDTH / TILE64_W; tile = tile + 1) begin : g_tile
        RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (en),
            .A_WEN      (write_en),
            .A_REN      (read_en),
            .A_ADDR     (addr),
            .A_DIN      (wdata[tile*TILE64_W+:TILE64_W]),
            .A_DLY      (1'b1),
            .A_DOUT     (rdata[tile*TILE64_W+:TILE64_W]),
            .A_BM       ({TILE64_W{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR({ADDR_W{1'b0}}),
            .A_BIST_DIN ({TILE64_W{1'b0}}),
            .A_BIST_BM  ({TILE64_W{1'b0}})
        );
      end
    end else if (DEPTH == 4096 && WIDTH == 16) begin : g_4096x16
      RM_IHPSG13_1P_4096x16_c3_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (en),
          .A_WEN      (write_en),
          .A_REN      (read_en),
          .A_ADDR     (addr),
          .A_DIN      (wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (rdata),
          .A_BM       ({WIDTH{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN ({WIDTH{1'b0}}),
          .A_BIST_BM  ({WIDTH{1'b0}})
      );
    end else if (DEPTH == 8192 && WIDTH == 8) begin : g_8192x8
      // Two 4096-word banks. The bank of the last read picks the output,
      // so rdata holds across writes like the macro itself.
      reg              bank_q;
      wire [WIDTH-1:0] bank_rdata[0:1];
      genvar bank;
      always @(posedge clk) begin
        if (read_en) begin
          bank_q <= addr[BANK_ADDR_W_8K];
        end
      end
      for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
        wire bank_sel;
        assign bank_sel = (addr[BANK_ADDR_W_8K] == bank);
        RM_IHPSG13_1P_4096x8_c3_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (en & bank_sel),
            .A_WEN      (write_en & bank_sel),
            .A_REN      (read_en & bank_sel),
            .A_ADDR     (addr[BANK_ADDR_W_8K-1:0]),
            .A_DIN      (wdata),
            .A_DLY      (1'b1),
            .A_DOUT     (bank_rdata[bank]),
            .A_BM       ({WIDTH{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR({BANK_ADDR_W_8K{1'b0}}),
            .A_BIST_DIN ({WIDTH{1'b0}}),
            .A_BIST_BM  ({WIDTH{1'b0}})
        );
      end
      assign rdata = bank_rdata[bank_q];
    end else begin : g_no_mapping
      rsf_ram_sp_size_has_no_macro_mapping u_error ();
    end
  endgenerate

`endif

endmodule
