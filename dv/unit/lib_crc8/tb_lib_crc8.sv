// Unit test of rsf_crc8 against a table-driven byte-wise reference
module tb_lib_crc8;

  `include "lib_tb_check.svh"

  localparam int HEADER_W = 56;
  localparam int CHECK_W = 72;
  localparam int TRIALS = 5000;

  logic [HEADER_W-1:0] header;
  logic [ CHECK_W-1:0] ascii;
  logic                lat;
  logic [         7:0] header_crc;
  logic [         7:0] ascii_crc;
  logic [         7:0] table_q    [256];

  rsf_crc8 #(
      .DATA_W(HEADER_W)
  ) dut (
      .data(header),
      .lat (lat),
      .crc (header_crc)
  );

  rsf_crc8 #(
      .DATA_W(CHECK_W)
  ) dut_check (
      .data(ascii),
      .lat (1'b0),
      .crc (ascii_crc)
  );

  // byte table of x^8 + x^2 + x + 1
  function automatic logic [7:0] table_entry(logic [7:0] index);
    logic [7:0] value;
    value = index;
    repeat (8) value = value[7] ? ((value << 1) ^ 8'h07) : (value << 1);
    return value;
  endfunction

  // most significant byte first
  function automatic logic [7:0] reference(logic [HEADER_W-1:0] value);
    logic [7:0] crc;
    crc = 8'h00;
    for (int i = HEADER_W / 8 - 1; i >= 0; i--) crc = table_q[crc^value[i*8+:8]];
    return crc;
  endfunction

  initial begin
    lat = 1'b0;
    for (int i = 0; i < 256; i++) table_q[i] = table_entry(8'(i));

    // "123456789", first character in the top byte
    ascii = "123456789";
    #1;
    check_word("check value", ascii_crc, 8'hF4);

    for (int trial = 0; trial < TRIALS; trial++) begin
      header = {$urandom, $urandom};
      if (trial == 0) header = '0;
      if (trial == 1) header = '1;
      lat = ($urandom_range(0, 7) == 0);
      #1;
      check_word($sformatf("header %h lat %b crc", header, lat), header_crc, reference(header
                 ) ^ {7'd0, lat});
    end

    finish_test();
  end

endmodule
