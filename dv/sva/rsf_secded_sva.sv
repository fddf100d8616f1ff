// Bound checker for rsf_secded_dec: the corrected word is a codeword
module rsf_secded_sva (
    input logic [63:0] data,
    input logic [ 7:0] check,
    input logic [63:0] data_out,
    input logic        err_single,
    input logic        err_double
);

  `include "rsf_secded_h.vh"

  logic [7:0] syndrome;
  logic [7:0] syndrome_out;

  function automatic logic [7:0] encode(input logic [63:0] word);
    for (int row = 0; row < 8; row++) begin
      encode[row] = ^(word & RSF_SECDED_H[row*64+:64]);
    end
  endfunction

  assign syndrome     = encode(data) ^ check;
  assign syndrome_out = encode(data_out) ^ check;

  // The decoder has no clock, so these are deferred immediate assertions.
  always_comb begin
    a_clean :
    assert final (err_single || err_double || (syndrome == '0 && data_out == data))
    else $error("rsf_secded_dec passed a word with syndrome %h", syndrome);

    a_single :
    assert final (!err_single || (!err_double && $countones(
        data_out ^ data
    ) <= 1 && $countones(
        syndrome_out
    ) + $countones(
        data_out ^ data
    ) == 1))
    else $error("rsf_secded_dec single correction leaves syndrome %h", syndrome_out);

    a_double :
    assert final (!err_double || (syndrome != '0 && data_out == data))
    else $error("rsf_secded_dec uncorrectable word changed");
  end

endmodule
