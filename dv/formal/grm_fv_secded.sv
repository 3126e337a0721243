// ============================================================================
// grm_fv_secded.sv : round trip of the SECDED encoder and decoder
// ============================================================================

module grm_fv_secded
  import grm_pkg::*;
(
    input logic        clk,
    input word_t       word,
    input logic  [6:0] first_bit,
    input logic  [6:0] second_bit,
    input logic  [1:0] flips
);

  localparam int unsigned CODE_W = ECC_WORD_W;

  ecc_word_t              stored;
  ecc_word_t              upset;
  logic      [CODE_W-1:0] flip_mask;
  word_t                  read_word;
  logic                   corrected;
  logic                   fatal;

  grm_secded_enc u_enc (
      .word    (word),
      .ecc_word(stored)
  );

  // No, one or two distinct bits of the stored word inverted
  always_comb begin
    flip_mask = '0;
    if (flips >= 2'd1) flip_mask[first_bit] = 1'b1;
    if (flips >= 2'd2) flip_mask[second_bit] = 1'b1;
  end

  assign upset = stored ^ flip_mask;

  grm_secded_dec u_dec (
      .ecc_word (upset),
      .word     (read_word),
      .corrected(corrected),
      .fatal    (fatal)
  );

  logic inputs_ok;
  assign inputs_ok = first_bit < 7'(CODE_W) && second_bit < 7'(CODE_W) && first_bit != second_bit
                     && flips <= 2'd2;

  logic p_clean;
  logic p_single;
  logic p_double;
  assign p_clean  = flips != 2'd0 || (read_word == word && !corrected && !fatal);
  assign p_single = flips != 2'd1 || (read_word == word && corrected && !fatal);
  assign p_double = flips != 2'd2 || fatal;

`ifdef FORMAL
  always_comb begin
    assume (inputs_ok);
    a_clean : assert (p_clean);
    a_single : assert (p_single);
    a_double : assert (p_double);
  end
`else
  a_clean :
  assert property (@(posedge clk) inputs_ok |-> p_clean);
  a_single :
  assert property (@(posedge clk) inputs_ok |-> p_single);
  a_double :
  assert property (@(posedge clk) inputs_ok |-> p_double);
`endif

endmodule
