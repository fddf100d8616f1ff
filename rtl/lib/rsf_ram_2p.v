// Two-port RAM wrapper with two independent read-write ports.
// Reads return data in the next cycle and hold until the next read on that
// port. A read and a write of the same address in one cycle return the old
// word. Writes of one address on both ports in one cycle are illegal.
// RSF_SRAM_MACROS tiles the IHP SG13G2 two-port macros, small tables stay in flops.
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

  localparam integer FLOP_BITS = 1024;
  localparam integer FLOP_LIMIT = 4096;

  // A 16-bit cell is taken when the width would leave at least half of a
  // 32-bit tile empty (512 x 34 takes three 512 x 16 macros, not two 512 x 32).
  localparam integer MACRO_DEPTH = (DEPTH > 1024) ? 1024 : DEPTH;
  localparam integer MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam NARROW = (WIDTH % 32 != 0) && (WIDTH % 32 <= 16);
  localparam integer MACRO_W = (MACRO_DEPTH == 64) ? ((WIDTH <= 22) ? 22 : 32) : (NARROW ? 16 : 32);
  localparam integer TILES = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam integer STORE_W = TILES * MACRO_W;
  localparam integer BANKS = DEPTH / MACRO_DEPTH;
  localparam integer BANK_W = (BANKS > 1) ? ADDR_W - MACRO_ADDR_W : 1;
  localparam SUPPORTED = (BANKS * MACRO_DEPTH == DEPTH) &&
      ((MACRO_DEPTH == 1024 && MACRO_W == 32) || MACRO_DEPTH == 512 || MACRO_DEPTH == 64);
  localparam FLOPS = (DEPTH * WIDTH <= FLOP_BITS) || (!SUPPORTED && DEPTH * WIDTH <= FLOP_LIMIT);

  wire a_read_en;
  wire a_write_en;
  wire b_read_en;
  wire b_write_en;

  assign a_read_en  = a_en & ~a_we;
  assign a_write_en = a_en & a_we;
  assign b_read_en  = b_en & ~b_we;
  assign b_write_en = b_en & b_we;

  genvar bank;
  genvar tile;
  generate
    if (FLOPS) begin : g_flops
      reg [WIDTH-1:0] mem_q[0:DEPTH-1];
      reg [WIDTH-1:0] a_rdata_q;
      reg [WIDTH-1:0] b_rdata_q;

      always @(posedge clk) begin
        if (a_write_en) begin
          mem_q[a_addr] <= a_wdata;
        end
        if (b_write_en) begin
          mem_q[b_addr] <= b_wdata;
        end
      end

      always @(posedge clk) begin
        if (a_read_en) begin
          a_rdata_q <= mem_q[a_addr];
        end
        if (b_read_en) begin
          b_rdata_q <= mem_q[b_addr];
        end
      end

      assign a_rdata = a_rdata_q;
      assign b_rdata = b_rdata_q;
    end else if (!SUPPORTED) begin : g_no_mapping
      rsf_ram_2p_size_has_no_macro_mapping u_error ();
    end else begin : g_macro
      wire [STORE_W-1:0] a_store_wdata;
      wire [STORE_W-1:0] b_store_wdata;
      wire [STORE_W-1:0] a_bank_rdata  [0:BANKS-1];
      wire [STORE_W-1:0] b_bank_rdata  [0:BANKS-1];
      wire [STORE_W-1:0] a_store_rdata;
      wire [STORE_W-1:0] b_store_rdata;

      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        wire a_sel;
        wire b_sel;

        if (BANKS == 1) begin : g_single
          assign a_sel = 1'b1;
          assign b_sel = 1'b1;
        end else begin : g_split
          assign a_sel = (a_addr[ADDR_W-1:MACRO_ADDR_W] == bank);
          assign b_sel = (b_addr[ADDR_W-1:MACRO_ADDR_W] == bank);
        end

        for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
          wire               a_macro_en;
          wire               a_macro_write;
          wire               a_macro_read;
          wire [MACRO_W-1:0] a_macro_wdata;
          wire [MACRO_W-1:0] a_macro_rdata;
          wire               b_macro_en;
          wire               b_macro_write;
          wire               b_macro_read;
          wire [MACRO_W-1:0] b_macro_wdata;
          wire [MACRO_W-1:0] b_macro_rdata;

          assign a_macro_en    = a_en & a_sel;
          assign a_macro_write = a_write_en & a_sel;
          assign a_macro_read  = a_read_en & a_sel;
          assign a_macro_wdata = a_store_wdata[tile*MACRO_W+:MACRO_W];
          assign b_macro_en    = b_en & b_sel;
          assign b_macro_write = b_write_en & b_sel;
          assign b_macro_read  = b_read_en & b_sel;
          assign b_macro_wdata = b_store_wdata[tile*MACRO_W+:MACRO_W];
          assign a_bank_rdata[bank][tile*MACRO_W+:MACRO_W] = a_macro_rdata;
          assign b_bank_rdata[bank][tile*MACRO_W+:MACRO_W] = b_macro_rdata;

          // one instance per macro cell, the connections differ only in the cell name
          if (MACRO_DEPTH == 1024) begin : g_1024x32
            RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (a_macro_en),
                .A_WEN      (a_macro_write),
                .A_REN      (a_macro_read),
                .A_ADDR     (a_addr[MACRO_ADDR_W-1:0]),
                .A_DIN      (a_macro_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (a_macro_rdata),
                .A_BM       ({MACRO_W{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                .A_BIST_DIN ({MACRO_W{1'b0}}),
                .A_BIST_BM  ({MACRO_W{1'b0}}),
                .B_CLK      (clk),
                .B_MEN      (b_macro_en),
                .B_WEN      (b_macro_write),
                .B_REN      (b_macro_read),
                .B_ADDR     (b_addr[MACRO_ADDR_W-1:0]),
                .B_DIN      (b_macro_wdata),
                .B_DLY      (1'b1),
                .B_DOUT     (b_macro_rdata),
                .B_BM       ({MACRO_W{1'b1}}),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                .B_BIST_DIN ({MACRO_W{1'b0}}),
                .B_BIST_BM  ({MACRO_W{1'b0}})
            );
          end else if (MACRO_DEPTH == 512 && MACRO_W == 32) begin : g_512x32
            RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (a_macro_en),
                .A_WEN      (a_macro_write),
                .A_REN      (a_macro_read),
                .A_ADDR     (a_addr[MACRO_ADDR_W-1:0]),
                .A_DIN      (a_macro_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (a_macro_rdata),
                .A_BM       ({MACRO_W{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                .A_BIST_DIN ({MACRO_W{1'b0}}),
                .A_BIST_BM  ({MACRO_W{1'b0}}),
                .B_CLK      (clk),
                .B_MEN      (b_macro_en),
                .B_WEN      (b_macro_write),
                .B_REN      (b_macro_read),
                .B_ADDR     (b_addr[MACRO_ADDR_W-1:0]),
                .B_DIN      (b_macro_wdata),
                .B_DLY      (1'b1),
                .B_DOUT     (b_macro_rdata),
                .B_BM       ({MACRO_W{1'b1}}),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                .B_BIST_DIN ({MACRO_W{1'b0}}),
                .B_BIST_BM  ({MACRO_W{1'b0}})
            );
          end else if (MACRO_DEPTH == 512) begin : g_512x16
            RM_IHPSG13_2P_512x16_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (a_macro_en),
                .A_WEN      (a_macro_write),
                .A_REN      (a_macro_read),
                .A_ADDR     (a_addr[MACRO_ADDR_W-1:0]),
                .A_DIN      (a_macro_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (a_macro_rdata),
                .A_BM       ({MACRO_W{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                .A_BIST_DIN ({MACRO_W{1'b0}}),
                .A_BIST_BM  ({MACRO_W{1'b0}}),
                .B_CLK      (clk),
                .B_MEN      (b_macro_en),
                .B_WEN      (b_macro_write),
                .B_REN      (b_macro_read),
                .B_ADDR     (b_addr[MACRO_ADDR_W-1:0]),
                .B_DIN      (b_macro_wdata),
                .B_DLY      (1'b1),
                .B_DOUT     (b_macro_rdata),
                .B_BM       ({MACRO_W{1'b1}}),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                .B_BIST_DIN ({MACRO_W{1'b0}}),
                .B_BIST_BM  ({MACRO_W{1'b0}})
            );
          end else if (MACRO_W == 32) begin : g_64x32
            RM_IHPSG13_2P_64x32_c2 u_macro (
                .A_CLK (clk),
                .A_MEN (a_macro_en),
                .A_WEN (a_macro_write),
                .A_REN (a_macro_read),
                .A_ADDR(a_addr[MACRO_ADDR_W-1:0]),
                .A_DIN (a_macro_wdata),
                .A_DLY (1'b1),
                .A_DOUT(a_macro_rdata),
                .B_CLK (clk),
                .B_MEN (b_macro_en),
                .B_WEN (b_macro_write),
                .B_REN (b_macro_read),
                .B_ADDR(b_addr[MACRO_ADDR_W-1:0]),
                .B_DIN (b_macro_wdata),
                .B_DLY (1'b1),
                .B_DOUT(b_macro_rdata)
            );
          end else begin : g_64x22
            RM_IHPSG13_2P_64x22_c2 u_macro (
                .A_CLK (clk),
                .A_MEN (a_macro_en),
                .A_WEN (a_macro_write),
                .A_REN (a_macro_read),
                .A_ADDR(a_addr[MACRO_ADDR_W-1:0]),
                .A_DIN (a_macro_wdata),
                .A_DLY (1'b1),
                .A_DOUT(a_macro_rdata),
                .B_CLK (clk),
                .B_MEN (b_macro_en),
                .B_WEN (b_macro_write),
                .B_REN (b_macro_read),
                .B_ADDR(b_addr[MACRO_ADDR_W-1:0]),
                .B_DIN (b_macro_wdata),
                .B_DLY (1'b1),
                .B_DOUT(b_macro_rdata)
            );
          end
        end
      end

      // The bank of the last read on each port picks its output, so rdata
      // holds across writes like the macro itself.
      if (BANKS == 1) begin : g_single_out
        assign a_store_rdata = a_bank_rdata[0];
        assign b_store_rdata = b_bank_rdata[0];
      end else begin : g_bank_out
        reg [BANK_W-1:0] a_bank_q;
        reg [BANK_W-1:0] b_bank_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            a_bank_q <= {BANK_W{1'b0}};
            b_bank_q <= {BANK_W{1'b0}};
          end else begin
            if (a_read_en) begin
              a_bank_q <= a_addr[ADDR_W-1:MACRO_ADDR_W];
            end
            if (b_read_en) begin
              b_bank_q <= b_addr[ADDR_W-1:MACRO_ADDR_W];
            end
          end
        end

        assign a_store_rdata = a_bank_rdata[a_bank_q];
        assign b_store_rdata = b_bank_rdata[b_bank_q];
      end

      assign a_rdata = a_store_rdata[WIDTH-1:0];
      assign b_rdata = b_store_rdata[WIDTH-1:0];

      // zero padding of the last tile
      if (STORE_W > WIDTH) begin : g_pad
        assign a_store_wdata = {{(STORE_W - WIDTH) {1'b0}}, a_wdata};
        assign b_store_wdata = {{(STORE_W - WIDTH) {1'b0}}, b_wdata};

        /* verilator lint_off UNUSEDSIGNAL */
        wire unused_pad = ^{a_store_rdata[STORE_W-1:WIDTH], b_store_rdata[STORE_W-1:WIDTH]};
        /* verilator lint_on UNUSEDSIGNAL */
      end else begin : g_full
        assign a_store_wdata = a_wdata;
        assign b_store_wdata = b_wdata;
      end
    end
  endgenerate

`endif

endmodule
