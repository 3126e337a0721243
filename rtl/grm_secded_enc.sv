// ============================================================================
// grm_secded_enc.sv : (72,80) SECDED check-bit encoder
// ============================================================================

module grm_secded_enc
  import grm_pkg::*;
(
    input  word_t     word,
    output ecc_word_t ecc_word
);

  localparam int unsigned HAMMING_W = ECC_W - 1;

  typedef logic [HAMMING_W-1:0] position_t;

  // Data bit i sits at the i-th Hamming position that is not a power of two
  // (3, 5, 6, 7, 9, ...). Check bit j covers the positions with bit j set, and
  // check bit 7 makes the parity of all 80 bits even.
  function automatic position_t [WORD_W-1:0] data_positions();
    int unsigned position;
    position = 3;
    for (int unsigned index = 0; index < WORD_W; index++) begin
      while ((position & (position - 1)) == 0) position++;
      data_positions[index] = position_t'(position);
      position++;
    end
  endfunction

  function automatic logic [HAMMING_W-1:0][WORD_W-1:0] check_masks();
    position_t [WORD_W-1:0] positions;
    positions = data_positions();
    for (int unsigned check = 0; check < HAMMING_W; check++) begin
      for (int unsigned index = 0; index < WORD_W; index++) begin
        check_masks[check][index] = positions[index][check];
      end
    end
  endfunction

  localparam logic [HAMMING_W-1:0][WORD_W-1:0] CHECK_MASK = check_masks();

  logic [HAMMING_W-1:0] hamming;

  always_comb begin
    for (int unsigned check = 0; check < HAMMING_W; check++) begin
      hamming[check] = ^(word & CHECK_MASK[check]);
    end
  end

  assign ecc_word.word  = word;
  assign ecc_word.check = {(^word) ^ (^hamming), hamming};

endmodule
