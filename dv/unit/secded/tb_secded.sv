// ============================================================================
// tb_secded.sv : SECDED encoder and decoder unit test
// ============================================================================

module tb_secded;
  import grm_pkg::*;

  localparam int unsigned NUM_WORDS = 400;
  localparam int unsigned NUM_EXHAUSTIVE = 4;
  localparam int unsigned NUM_DOUBLES = 200;
  localparam int unsigned NUM_PAIRS = 2000;

  word_t     enc_word;
  ecc_word_t enc_out;
  ecc_word_t dec_in;
  word_t     dec_word;
  logic      dec_corrected;
  logic      dec_fatal;

  grm_secded_enc u_enc (
      .word    (enc_word),
      .ecc_word(enc_out)
  );

  grm_secded_dec u_dec (
      .ecc_word (dec_in),
      .word     (dec_word),
      .corrected(dec_corrected),
      .fatal    (dec_fatal)
  );

  int unsigned seed;
  int unsigned checks;

  function automatic word_t random_word();
    return WORD_W'({$urandom(), $urandom(), $urandom()});
  endfunction

  task automatic encode(input word_t word, output ecc_word_t coded);
    enc_word = word;
    #1;
    coded = enc_out;
  endtask

  task automatic expect_decode(input ecc_word_t coded, input word_t word, input logic corrected,
                               input logic fatal, input string what);
    dec_in = coded;
    #1;
    checks++;
    if (dec_fatal !== fatal || dec_corrected !== corrected) begin
      $fatal(1, "%s: corrected %b fatal %b, expected %b %b", what, dec_corrected, dec_fatal,
             corrected, fatal);
    end
    if (!fatal && dec_word !== word) begin
      $fatal(1, "%s: word %h, expected %h", what, dec_word, word);
    end
  endtask

  function automatic ecc_word_t flip(input ecc_word_t coded, input int unsigned position);
    logic [ECC_WORD_W-1:0] bits;
    bits = coded;
    bits[position] = ~bits[position];
    return bits;
  endfunction

  // ==========================================================================
  // Code properties
  // ==========================================================================
  task automatic check_code(input word_t word);
    ecc_word_t coded;
    encode(word, coded);
    if (coded.word !== word) $fatal(1, "data bits altered by the encoder: %h", word);
    if (^coded !== 1'b0) $fatal(1, "odd parity over the code word of %h", word);
    expect_decode(coded, word, 1'b0, 1'b0, "clean word");
  endtask

  // Linear code: the check bits of a ^ b are those of a and b combined
  task automatic check_linear(input word_t word_a, input word_t word_b);
    ecc_word_t coded_a;
    ecc_word_t coded_b;
    ecc_word_t coded_ab;
    encode(word_a, coded_a);
    encode(word_b, coded_b);
    encode(word_a ^ word_b, coded_ab);
    checks++;
    if (coded_ab !== (coded_a ^ coded_b)) $fatal(1, "encoder not linear");
  endtask

  // Minimum distance 4: no nonzero code word of weight below 4
  task automatic check_distance();
    ecc_word_t coded;
    word_t     word;
    for (int unsigned first = 0; first < WORD_W; first++) begin
      for (int unsigned second = first; second < WORD_W; second++) begin
        word = '0;
        word[first] = 1'b1;
        word[second] = 1'b1;
        if (first == second || word != '0) begin
          encode(word, coded);
          checks++;
          if ($countones(coded) < 4) begin
            $fatal(1, "code word of weight %0d for data bits %0d and %0d", $countones(coded),
                   first, second);
          end
        end
      end
    end
  endtask

  // ==========================================================================
  // Error patterns
  // ==========================================================================
  task automatic check_singles(input word_t word);
    ecc_word_t coded;
    encode(word, coded);
    for (int unsigned position = 0; position < ECC_WORD_W; position++) begin
      expect_decode(flip(coded, position), word, 1'b1, 1'b0, $sformatf("single flip %0d", position
                    ));
    end
  endtask

  task automatic check_doubles_all(input word_t word);
    ecc_word_t coded;
    encode(word, coded);
    for (int unsigned first = 0; first < ECC_WORD_W; first++) begin
      for (int unsigned second = first + 1; second < ECC_WORD_W; second++) begin
        expect_decode(flip(flip(coded, first), second), word, 1'b0, 1'b1, $sformatf(
                      "double flip %0d %0d", first, second));
      end
    end
  endtask

  task automatic check_doubles_random(input word_t word);
    ecc_word_t   coded;
    int unsigned first;
    int unsigned second;
    encode(word, coded);
    for (int unsigned count = 0; count < NUM_DOUBLES; count++) begin
      first  = $urandom_range(ECC_WORD_W - 1);
      second = (first + 1 + $urandom_range(ECC_WORD_W - 2)) % ECC_WORD_W;
      expect_decode(flip(flip(coded, first), second), word, 1'b0, 1'b1, $sformatf(
                    "double flip %0d %0d", first, second));
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    word_t word;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks = 0;

    check_distance();

    for (int unsigned count = 0; count < NUM_PAIRS; count++) begin
      check_linear(random_word(), random_word());
    end

    for (int unsigned count = 0; count < NUM_WORDS; count++) begin
      case (count)
        0:       word = '0;
        1:       word = '1;
        default: word = random_word();
      endcase
      check_code(word);
      check_singles(word);
      if (count < NUM_EXHAUSTIVE) begin
        check_doubles_all(word);
      end else begin
        check_doubles_random(word);
      end
    end

    $display("tb_secded: %0d checks, seed %0d", checks, seed);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #10_000_000;
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
