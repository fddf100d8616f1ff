// Formal harness of the Hsiao (72,64) encoder and decoder over every word
// and every pattern of up to two flipped codeword bits
module secded_code (
    input logic [63:0] data,
    input logic        lat,
    input logic [ 6:0] flip_a,
    input logic        flip_a_on,
    input logic [ 6:0] flip_b,
    input logic        flip_b_on
);

  logic [ 7:0] check;
  logic [71:0] flips;
  logic [71:0] errors;
  logic [71:0] received;
  logic [63:0] data_out;
  logic        err_single;
  logic        err_double;
  int          weight;

  rsf_secded_enc u_enc (
      .data (data),
      .lat  (lat),
      .check(check)
  );

  // The latent input flips check bit 0 in the encoder, so it counts as one
  // more error.
  assign flips    = (72'(flip_a_on) << flip_a) ^ (72'(flip_b_on) << flip_b);
  assign received = {check, data} ^ flips;
  assign errors   = flips ^ (72'(lat) << 64);
  assign weight   = $countones(errors);

  rsf_secded_dec u_dec (
      .data      (received[63:0]),
      .check     (received[71:64]),
      .data_out  (data_out),
      .err_single(err_single),
      .err_double(err_double)
  );

  always_comb begin
    assume (flip_a < 7'd72 && flip_b < 7'd72);
    assume (weight <= 2);
    if (weight == 0) assert (data_out == data && !err_single && !err_double);
    if (weight == 1) assert (data_out == data && err_single && !err_double);
    if (weight == 2) assert (!err_single && err_double);
  end

endmodule
