// Header CRC-8, polynomial x^8 + x^2 + x + 1, zero initial value, MSB first
module rsf_crc8 #(
    parameter integer DATA_W = 56
) (
    input  wire [DATA_W-1:0] data,
    input  wire              lat,
    output wire [       7:0] crc
);

  localparam [7:0] POLY = 8'h07;

  reg     [7:0] remainder;
  reg           feedback;
  integer       i;

  always @* begin
    remainder = 8'h00;
    for (i = DATA_W - 1; i >= 0; i = i - 1) begin
      feedback  = remainder[7] ^ data[i];
      remainder = {remainder[6:0], 1'b0} ^ (feedback ? POLY : 8'h00);
    end
  end

  assign crc = remainder ^ {7'd0, lat};

endmodule
