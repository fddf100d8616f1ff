// Unit test of rsf_crc16 against a table-driven byte-wise reference
module tb_lib_crc16;

  `include "lib_tb_check.svh"

  localparam int PAYLOAD_BYTES = 62;
  localparam int CHECK_BYTES = 9;
  localparam int TRIALS = 3000;

  logic  [8*PAYLOAD_BYTES-1:0] payload;
  logic  [  8*CHECK_BYTES-1:0] ascii;
  logic                        lat;
  logic  [               15:0] payload_crc;
  logic  [               15:0] ascii_crc;
  logic  [               15:0] table_q     [256];
  string                       text;

  rsf_crc16 #(
      .DATA_BYTES(PAYLOAD_BYTES)
  ) dut (
      .data(payload),
      .lat (lat),
      .crc (payload_crc)
  );

  rsf_crc16 #(
      .DATA_BYTES(CHECK_BYTES)
  ) dut_check (
      .data(ascii),
      .lat (1'b0),
      .crc (ascii_crc)
  );

  function automatic logic [15:0] table_entry(logic [7:0] index);
    logic [15:0] value;
    value = {index, 8'h00};
    repeat (8) value = value[15] ? ((value << 1) ^ 16'h1021) : (value << 1);
    return value;
  endfunction

  // byte 0 first
  function automatic logic [15:0] reference(logic [8*PAYLOAD_BYTES-1:0] value);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int i = 0; i < PAYLOAD_BYTES; i++) crc = (crc << 8) ^ table_q[crc[15:8]^value[i*8+:8]];
    return crc;
  endfunction

  initial begin
    lat = 1'b0;
    for (int i = 0; i < 256; i++) table_q[i] = table_entry(8'(i));

    // "123456789" with the first character in byte 0
    text = "123456789";
    for (int i = 0; i < CHECK_BYTES; i++) ascii[i*8+:8] = text[i];
    #1;
    check_word("check value", ascii_crc, 16'h29B1);

    for (int trial = 0; trial < TRIALS; trial++) begin
      for (int i = 0; i < (PAYLOAD_BYTES + 3) / 4; i++) payload[i*32+:32] = $urandom;
      if (trial == 0) payload = '0;
      if (trial == 1) payload = '1;
      lat = ($urandom_range(0, 7) == 0);
      #1;
      check_word($sformatf("trial %0d lat %b crc", trial, lat), payload_crc, reference(payload
                 ) ^ {15'd0, lat});
    end

    finish_test();
  end

endmodule
