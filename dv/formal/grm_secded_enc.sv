// ============================================================================
// grm_secded_enc.sv : check-bit encoder stand-in for switch proofs
// ============================================================================

// Passes the word with zero check bits. The switch proofs keep the buffer
// RAM free of upsets, so only the round trip of the real encoder and
// decoder matters, and grm_fv_secded proves it.
module grm_secded_enc
  import grm_pkg::*;
(
    input  word_t     word,
    output ecc_word_t ecc_word
);

  assign ecc_word.check = '0;
  assign ecc_word.word  = word;

endmodule
