// ============================================================================
// grm_secded_dec.sv : (72,80) SECDED check and correction
// ============================================================================

module grm_secded_dec
  import grm_pkg::*;
(
    input  ecc_word_t ecc_word,
    output word_t     word,
    output logic      corrected,
    output logic      fatal
);

  localparam int unsigned HAMMING_W = ECC_W - 1;
  localparam int unsigned LAST_POSITION = WORD_W + HAMMING_W;

  typedef logic [HAMMING_W-1:0] position_t;

  // Same placement as grm_secded_enc
  function automatic position_t [WORD_W-1:0] data_positions();
    int unsigned position;
    position = 3;
    for (int unsigned index = 0; index < WORD_W; index++) begin
      while ((position & (position - 1)) == 0) position++;
      data_positions[index] = position_t'(position);
      position++;
    end
  endfunction

  localparam position_t [WORD_W-1:0] DATA_POSITION = data_positions();

  // ==========================================================================
  // Syndrome
  // ==========================================================================
  ecc_word_t recoded;
  logic      unused_recoded_word;
  position_t syndrome;
  logic      parity_error;

  grm_secded_enc u_enc (
      .word    (ecc_word.word),
      .ecc_word(recoded)
  );

  assign unused_recoded_word = ^recoded.word;
  assign syndrome            = recoded.check[HAMMING_W-1:0] ^ ecc_word.check[HAMMING_W-1:0];
  assign parity_error        = ^ecc_word;

  // ==========================================================================
  // Correction
  // ==========================================================================
  logic [WORD_W-1:0] flip;

  always_comb begin
    for (int unsigned index = 0; index < WORD_W; index++) begin
      flip[index] = parity_error && (syndrome == DATA_POSITION[index]);
    end
  end

  // A syndrome past the last used position with odd parity comes from three
  // or more flips, so it is reported as fatal rather than corrected.
  assign word      = ecc_word.word ^ flip;
  assign corrected = parity_error && (32'(syndrome) <= LAST_POSITION);
  assign fatal     = parity_error ? (32'(syndrome) > LAST_POSITION) : (syndrome != '0);

endmodule
