// Unit test of rsf_secded_enc and rsf_secded_dec
module tb_lib_secded;

  `include "lib_tb_check.svh"

  localparam int TRIALS = 3000;

  logic [63:0] data;
  logic        lat;
  logic [ 7:0] check;
  logic [63:0] rx_data;
  logic [ 7:0] rx_check;
  logic [63:0] data_out;
  logic        err_single;
  logic        err_double;
  logic [ 7:0] column     [64];

  rsf_secded_enc u_enc (
      .data (data),
      .lat  (lat),
      .check(check)
  );

  rsf_secded_dec u_dec (
      .data      (rx_data),
      .check     (rx_check),
      .data_out  (data_out),
      .err_single(err_single),
      .err_double(err_double)
  );

  // flip codeword bit 0..71, data bits first
  task automatic receive(input int flip_a, input int flip_b);
    logic [71:0] word;
    word = {check, data};
    if (flip_a >= 0) word[flip_a] = ~word[flip_a];
    if (flip_b >= 0) word[flip_b] = ~word[flip_b];
    rx_data  = word[63:0];
    rx_check = word[71:64];
    #1;
  endtask

  initial begin
    lat = 1'b0;

    // Hsiao structure from the encoder alone
    for (int i = 0; i < 64; i++) begin
      data = 64'd1 << i;
      #1;
      column[i] = check;
      if ($countones(check) % 2 != 1 || $countones(check) < 3)
        fail($sformatf("column %0d weight", i));
      for (int j = 0; j < i; j++)
      if (column[j] == column[i]) fail($sformatf("columns %0d and %0d equal", j, i));
    end
    data = '0;
    #1;
    if (check !== 8'h00) fail("zero data gives nonzero check");

    for (int trial = 0; trial < TRIALS; trial++) begin
      int first;
      int second;
      data = {$urandom, $urandom};
      if (trial == 0) data = '0;
      if (trial == 1) data = '1;
      #1;

      // linearity against the column table
      begin
        logic [7:0] expect_check;
        expect_check = '0;
        for (int i = 0; i < 64; i++) if (data[i]) expect_check ^= column[i];
        if (check !== expect_check) fail("check not linear in the data");
      end

      receive(-1, -1);
      if (data_out !== data || err_single || err_double) fail("clean word");

      first = $urandom_range(0, 71);
      receive(first, -1);
      if (data_out !== data || !err_single || err_double)
        fail($sformatf("single flip of bit %0d", first));

      second = $urandom_range(0, 70);
      if (second >= first) second++;
      receive(first, second);
      if (err_single || !err_double)
        fail($sformatf("double flip of bits %0d and %0d", first, second));
    end

    // every single position once
    data = {$urandom, $urandom};
    #1;
    for (int position = 0; position < 72; position++) begin
      receive(position, -1);
      if (data_out !== data || !err_single || err_double)
        fail($sformatf("single flip at %0d", position));
    end

    // latent input flips one check bit
    lat = 1'b1;
    #1;
    receive(-1, -1);
    if (data_out !== data || !err_single || err_double)
      fail("latent fault not seen as a single error");
    lat = 1'b0;

    finish_test();
  end

endmodule
