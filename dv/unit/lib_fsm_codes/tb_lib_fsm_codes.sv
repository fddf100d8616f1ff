// Unit test of the state codes in rsf_fsm_codes.vh
module tb_lib_fsm_codes;

  `include "lib_tb_check.svh"

  `include "rsf_fsm_codes.vh"

  localparam int STATES = 32;

  logic [RSF_FSM_W-1:0] codes        [STATES];
  int                   min_distance;

  initial begin
    codes = '{
        RSF_FSM_S0,
        RSF_FSM_S1,
        RSF_FSM_S2,
        RSF_FSM_S3,
        RSF_FSM_S4,
        RSF_FSM_S5,
        RSF_FSM_S6,
        RSF_FSM_S7,
        RSF_FSM_S8,
        RSF_FSM_S9,
        RSF_FSM_S10,
        RSF_FSM_S11,
        RSF_FSM_S12,
        RSF_FSM_S13,
        RSF_FSM_S14,
        RSF_FSM_S15,
        RSF_FSM_S16,
        RSF_FSM_S17,
        RSF_FSM_S18,
        RSF_FSM_S19,
        RSF_FSM_S20,
        RSF_FSM_S21,
        RSF_FSM_S22,
        RSF_FSM_S23,
        RSF_FSM_S24,
        RSF_FSM_S25,
        RSF_FSM_S26,
        RSF_FSM_S27,
        RSF_FSM_S28,
        RSF_FSM_S29,
        RSF_FSM_S30,
        RSF_FSM_S31
    };
    if (RSF_FSM_W != 9) begin
      $display("%%Error: RSF_FSM_W is %0d", RSF_FSM_W);
      errors++;
    end

    // pairwise distance
    min_distance = RSF_FSM_W;
    for (int i = 0; i < STATES; i++) begin
      for (int j = i + 1; j < STATES; j++) begin
        int distance;
        distance = $countones(codes[i] ^ codes[j]);
        if (distance < min_distance) min_distance = distance;
        if (distance < 3) begin
          $display("%%Error: states %0d and %0d at distance %0d", i, j, distance);
          errors++;
        end
      end
    end

    // data bits at positions 9, 7, 6, 5 and 3 carry the state number
    for (int i = 0; i < STATES; i++) begin
      logic [4:0] number;
      number = {codes[i][8], codes[i][6], codes[i][5], codes[i][4], codes[i][2]};
      if (number != 5'(i)) begin
        $display("%%Error: state %0d code %b holds number %0d", i, codes[i], number);
        errors++;
      end
    end

    // the paper's eight-state example for the low three bits
    if (codes[1] !== 9'b000000111 || codes[2] !== 9'b000011001 || codes[7] !== 9'b000110100) begin
      $display("%%Error: codes differ from the published example");
      errors++;
    end

    $display("minimum distance %0d", min_distance);
    finish_test();
  end

endmodule
