// Free map of the resequencing memory.
// Every address has a bit that is set while the address is free. The lowest
// free address is offered for allocation, and three addresses can be returned
// in the same cycle. After reset every address is free, so no init walk is
// needed. A count of the free addresses is kept next to the map, so
// alloc_any comes from flops without an OR over the whole map.
module rsf_rob_free #(
    parameter integer CELLS  = 512,
    parameter integer ADDR_W = 9
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              lat,
    input  wire              alloc,
    output wire [ADDR_W-1:0] alloc_addr,
    output wire              alloc_any,
    input  wire              free_a,
    input  wire [ADDR_W-1:0] free_a_addr,
    input  wire              free_b,
    input  wire [ADDR_W-1:0] free_b_addr,
    input  wire              free_c,
    input  wire [ADDR_W-1:0] free_c_addr,
    output wire              double_free,
    output wire              err
);

  localparam integer WordW = 64;
  localparam integer WordIdxW = 6;
  localparam integer NumWords = CELLS / WordW;
  localparam integer WordSelW = ADDR_W - WordIdxW;

  wire    [            CELLS-1:0] map_q;
  reg     [            CELLS-1:0] map_d;
  wire    [         NumWords-1:0] word_err;
  wire    [         NumWords-1:0] word_any;
  wire    [WordIdxW*NumWords-1:0] word_low;
  reg     [         WordSelW-1:0] word_sel;
  reg     [            CELLS-1:0] alloc_mask;
  reg     [            CELLS-1:0] free_mask;
  wire                            double_free_err;
  wire    [             ADDR_W:0] count_q;
  wire    [             ADDR_W:0] count_d;
  wire                            count_err;
  integer                         word;

  // lowest free bit per word, then the lowest word with a free bit
  genvar g;
  generate
    for (g = 0; g < NumWords; g = g + 1) begin : g_low
      rsf_rob_lowest u_lowest (
          .bits (map_q[g*WordW+:WordW]),
          .index(word_low[g*WordIdxW+:WordIdxW])
      );
    end
  endgenerate

  always @* begin
    word_sel = {WordSelW{1'b0}};
    for (word = NumWords - 1; word >= 0; word = word - 1) begin
      if (word_any[word]) begin
        word_sel = word[WordSelW-1:0];
      end
    end
  end

  generate
    for (g = 0; g < NumWords; g = g + 1) begin : g_any
      assign word_any[g] = |map_q[g*WordW+:WordW];
    end
  endgenerate

  assign alloc_addr = {word_sel, word_low[word_sel*WordIdxW+:WordIdxW]};

  // next map
  always @* begin
    alloc_mask = {CELLS{1'b0}};
    free_mask  = {CELLS{1'b0}};
    if (alloc) begin
      alloc_mask[alloc_addr] = 1'b1;
    end
    if (free_a) begin
      free_mask[free_a_addr] = 1'b1;
    end
    if (free_b) begin
      free_mask[free_b_addr] = 1'b1;
    end
    if (free_c) begin
      free_mask[free_c_addr] = 1'b1;
    end
    map_d = (map_q & ~alloc_mask) | free_mask;
  end

  // Registered, so the flag never depends on the free inputs of this cycle
  rsf_preg #(
      .WIDTH(1)
  ) u_double_free (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (|(map_q & free_mask)),
      .q    (double_free),
      .err  (double_free_err)
  );

  // free addresses
  assign count_d = count_q - {{ADDR_W{1'b0}}, alloc} + {{ADDR_W{1'b0}}, free_a} +
                   {{ADDR_W{1'b0}}, free_b} + {{ADDR_W{1'b0}}, free_c};

  rsf_preg #(
      .WIDTH      (ADDR_W + 1),
      .RESET_VALUE(CELLS[ADDR_W:0])
  ) u_count (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (count_d),
      .q    (count_q),
      .err  (count_err)
  );

  assign alloc_any = |count_q;

  generate
    for (g = 0; g < NumWords; g = g + 1) begin : g_word
      rsf_preg #(
          .WIDTH      (WordW),
          .RESET_VALUE({WordW{1'b1}})
      ) u_map (
          .clk  (clk),
          .rst_n(rst_n),
          .lat  (lat),
          .en   (1'b1),
          .d    (map_d[g*WordW+:WordW]),
          .q    (map_q[g*WordW+:WordW]),
          .err  (word_err[g])
      );
    end
  endgenerate

  assign err = (|word_err) | double_free_err | count_err;

endmodule
