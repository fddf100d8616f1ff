// Hsiao (14,9) SECDED of a reorder table entry, lat flips check bit 0
module rsf_rob_ocode (
    input  wire [8:0] enc_data,
    input  wire       lat,
    output wire [4:0] enc_check,
    input  wire [8:0] dec_data,
    input  wire [4:0] dec_check,
    output wire [8:0] dec_fixed,
    output wire       dec_single,
    output wire       dec_double
);

  // data columns, nine of the ten weight-3 patterns
  localparam [44:0] Columns = {
    5'b11010, 5'b11001, 5'b10110, 5'b10101, 5'b10011, 5'b01110, 5'b01101, 5'b01011, 5'b00111
  };

  function automatic [4:0] check_of;
    input [8:0] data;
    integer i;
    begin
      check_of = 5'd0;
      for (i = 0; i < 9; i = i + 1) begin
        check_of = check_of ^ ({5{data[i]}} & Columns[i*5+:5]);
      end
    end
  endfunction

  wire [4:0] syndrome;
  wire [8:0] flip;
  wire       check_hit;

  assign enc_check = check_of(enc_data) ^ {4'd0, lat};

  assign syndrome  = check_of(dec_data) ^ dec_check;

  genvar i;
  generate
    for (i = 0; i < 9; i = i + 1) begin : g_flip
      assign flip[i] = (syndrome == Columns[i*5+:5]);
    end
  endgenerate

  assign check_hit  = (syndrome == 5'b00001) | (syndrome == 5'b00010) | (syndrome == 5'b00100) |
                      (syndrome == 5'b01000) | (syndrome == 5'b10000);
  assign dec_fixed = dec_data ^ flip;
  assign dec_single = (|flip) | check_hit;
  assign dec_double = (|syndrome) & ~dec_single;

endmodule
