// Free map of the resequencing memory.
// Every address has a bit that is set while the address is free. The lowest
// free address is offered for allocation, and three addresses can be returned
// in the same cycle. After reset every address is free, so no init walk is
// needed.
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
  reg     [WordIdxW*NumWords-1:0] word_low;
  reg     [         WordSelW-1:0] word_sel;
  reg     [            CELLS-1:0] alloc_mask;
  reg     [            CELLS-1:0] free_mask;
  wire                            double_free_err;
  integer                         word;

  // Lowest set bit of 64 as a tree of eight groups, no carry chain
  function automatic [2:0] lowest_of_eight;
    input [7:0] bits;
    integer k;
    begin
      lowest_of_eight = 3'd0;
      for (k = 7; k >= 0; k = k - 1) begin
        if (bits[k]) begin
          lowest_of_eight = k[2:0];
        end
      end
    end
  endfunction

  function automatic [WordIdxW-1:0] lowest_of_word;
    input [WordW-1:0] bits;
    reg     [7:0] group_any;
    reg     [2:0] group;
    integer       k;
    begin
      for (k = 0; k < 8; k = k + 1) begin
        group_any[k] = |bits[k*8+:8];
      end
      group          = lowest_of_eight(group_any);
      lowest_of_word = {group, lowest_of_eight(bits[group*8+:8])};
    end
  endfunction

  // lowest free bit per word, then the lowest word with a free bit
  always @* begin
    for (word = 0; word < NumWords; word = word + 1) begin
      word_low[word*WordIdxW+:WordIdxW] = lowest_of_word(map_q[word*WordW+:WordW]);
    end
    word_sel = {WordSelW{1'b0}};
    for (word = NumWords - 1; word >= 0; word = word - 1) begin
      if (word_any[word]) begin
        word_sel = word[WordSelW-1:0];
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < NumWords; g = g + 1) begin : g_any
      assign word_any[g] = |map_q[g*WordW+:WordW];
    end
  endgenerate

  assign alloc_addr = {word_sel, word_low[word_sel*WordIdxW+:WordIdxW]};
  assign alloc_any  = |word_any;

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

  assign err = (|word_err) | double_free_err;

endmodule
