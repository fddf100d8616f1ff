// Control payload CRC-16/CCITT-FALSE, byte 0 first and each byte MSB first
module rsf_crc16 #(
    parameter integer DATA_BYTES = 62
) (
    input  wire [8*DATA_BYTES-1:0] data,
    input  wire                    lat,
    output wire [            15:0] crc
);

  localparam [15:0] POLY = 16'h1021;
  localparam [15:0] INIT = 16'hFFFF;

  reg     [15:0] remainder;
  reg            feedback;
  integer        byte_index;
  integer        bit_index;

  always @* begin
    remainder = INIT;
    for (byte_index = 0; byte_index < DATA_BYTES; byte_index = byte_index + 1) begin
      for (bit_index = 7; bit_index >= 0; bit_index = bit_index - 1) begin
        feedback  = remainder[15] ^ data[8*byte_index+bit_index];
        remainder = {remainder[14:0], 1'b0} ^ (feedback ? POLY : 16'h0000);
      end
    end
  end

  assign crc = remainder ^ {15'd0, lat};

endmodule
