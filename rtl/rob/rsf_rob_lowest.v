// Index of the lowest set bit of 64, zero when none is set.
// A two-level tree of eight groups of eight, which avoids the 64-bit carry
// chain of bits & -bits.
module rsf_rob_lowest (
    input  wire [63:0] bits,
    output wire [ 5:0] index
);

  reg     [7:0] group_any;
  reg     [2:0] group;
  reg     [2:0] member;
  integer       k;

  always @* begin
    for (k = 0; k < 8; k = k + 1) begin
      group_any[k] = |bits[k*8+:8];
    end

    group = 3'd0;
    for (k = 7; k >= 0; k = k - 1) begin
      if (group_any[k]) begin
        group = k[2:0];
      end
    end

    member = 3'd0;
    for (k = 7; k >= 0; k = k - 1) begin
      if (bits[group*8+k]) begin
        member = k[2:0];
      end
    end
  end

  assign index = {group, member};

endmodule
