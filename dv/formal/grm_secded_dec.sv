// ============================================================================
// grm_secded_dec.sv : check-bit decoder stand-in for switch proofs
// ============================================================================

// Returns the stored word unchanged and flags nothing (see grm_secded_enc)
module grm_secded_dec
  import grm_pkg::*;
(
    input  ecc_word_t ecc_word,
    output word_t     word,
    output logic      corrected,
    output logic      fatal
);

  assign word      = ecc_word.word;
  assign corrected = 1'b0;
  assign fatal     = 1'b0;

endmodule
