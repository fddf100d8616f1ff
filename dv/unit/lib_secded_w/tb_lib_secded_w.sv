// Unit test of rsf_secded_enc_w and rsf_secded_dec_w at 8 lanes and 1 lane
module tb_lib_secded_w;

  `include "lib_tb_check.svh"

  localparam int LANES = 8;
  localparam int TRIALS = 2000;

  logic [LANES*64-1:0] data;
  logic                lat;
  logic [ LANES*8-1:0] check;
  logic [LANES*64-1:0] rx_data;
  logic [ LANES*8-1:0] rx_check;
  logic [LANES*64-1:0] data_out;
  logic                err_single;
  logic                err_double;
  logic [        63:0] narrow_data;
  logic [         7:0] narrow_check;
  logic [        63:0] narrow_out;
  logic [         7:0] lane_check;
  logic                narrow_single;
  logic                narrow_double;

  rsf_secded_enc_w #(
      .LANES(LANES)
  ) u_enc (
      .data (data),
      .lat  (lat),
      .check(check)
  );

  rsf_secded_dec_w #(
      .LANES(LANES)
  ) u_dec (
      .data      (rx_data),
      .check     (rx_check),
      .data_out  (data_out),
      .err_single(err_single),
      .err_double(err_double)
  );

  // lane reference through the single-lane primitive
  rsf_secded_enc u_lane_enc (
      .data (narrow_data),
      .lat  (1'b0),
      .check(lane_check)
  );

  rsf_secded_dec_w #(
      .LANES(1)
  ) u_narrow_dec (
      .data      (narrow_data),
      .check     (narrow_check),
      .data_out  (narrow_out),
      .err_single(narrow_single),
      .err_double(narrow_double)
  );

  // word bit index in {check, data}
  function automatic int data_bit(int lane, int position);
    return lane * 64 + position;
  endfunction

  function automatic int check_bit(int lane, int position);
    return LANES * 64 + lane * 8 + position;
  endfunction

  task automatic receive(input int flip_a, input int flip_b);
    logic [LANES*72-1:0] word;
    word = {check, data};
    if (flip_a >= 0) word[flip_a] = ~word[flip_a];
    if (flip_b >= 0) word[flip_b] = ~word[flip_b];
    rx_data  = word[LANES*64-1:0];
    rx_check = word[LANES*72-1:LANES*64];
    #1;
  endtask

  function automatic int random_bit(int lane);
    int position;
    position = $urandom_range(0, 71);
    return (position < 64) ? data_bit(lane, position) : check_bit(lane, position - 64);
  endfunction

  initial begin
    lat = 1'b0;
    for (int trial = 0; trial < TRIALS; trial++) begin
      int lane_a;
      int lane_b;
      int first;
      int second;
      for (int i = 0; i < LANES * 2; i++) data[i*32+:32] = $urandom;
      #1;

      // lane layout
      for (int lane = 0; lane < LANES; lane++) begin
        narrow_data = data[lane*64+:64];
        #1;
        if (check[lane*8+:8] !== lane_check) fail($sformatf("lane %0d check byte placement", lane));
      end

      receive(-1, -1);
      if (data_out !== data || err_single || err_double) fail("clean word");

      lane_a = $urandom_range(0, LANES - 1);
      first  = random_bit(lane_a);
      receive(first, -1);
      if (data_out !== data || !err_single || err_double)
        fail($sformatf("single flip at %0d", first));

      // two single errors in different lanes are both corrected
      lane_b = (lane_a + 1 + $urandom_range(0, LANES - 2)) % LANES;
      second = random_bit(lane_b);
      receive(first, second);
      if (data_out !== data || !err_single || err_double) fail("single flips in two lanes");

      // two flips in one lane
      do second = random_bit(lane_a); while (second == first);
      receive(first, second);
      if (!err_double) fail($sformatf("double flip %0d %0d not detected", first, second));

      // one-lane decoder
      narrow_data  = data[63:0];
      narrow_check = check[7:0];
      #1;
      if (narrow_out !== data[63:0] || narrow_single || narrow_double) fail("one-lane clean word");
      narrow_check[3] = ~narrow_check[3];
      #1;
      if (narrow_out !== data[63:0] || !narrow_single || narrow_double) fail("one-lane check flip");
    end

    lat = 1'b1;
    #1;
    receive(-1, -1);
    if (data_out !== data || !err_single || err_double) fail("latent fault");

    finish_test();
  end

endmodule
