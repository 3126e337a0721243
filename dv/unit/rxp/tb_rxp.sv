// ============================================================================
// tb_rxp.sv : receive port unit test against a reference model
// ============================================================================

module tb_rxp;
  import grm_pkg::*;

  localparam int unsigned TRAFFIC_CYCLES = 200_000;
  localparam int unsigned DRAIN_CYCLES = 500;
  localparam int unsigned STALL_LIMIT = 5_000;
  localparam int unsigned MAX_PACKET_WORDS = 12;

  // Event odds, one in N
  localparam int unsigned ODDS_CORRUPT = 40;
  localparam int unsigned ODDS_CREDIT_ERROR = 150;
  localparam int unsigned ODDS_PORT_DOWN = 2_500;
  localparam int unsigned ODDS_EMPTY = 25;
  localparam int unsigned ODDS_EEP = 8;
  localparam int unsigned ODDS_VOID = 4;
  localparam int unsigned ODDS_RESET = 25_000;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                       clk;
  // rst_n starts high, so that the first reset is a falling edge that the
  // asynchronous resets of the unit see
  logic                       rst_n = 1'b1;
  link_word_t                 codec_rxp_word;
  logic                       codec_rxp_link_up;
  logic                       cfg_rxp_port_enable;
  logic                       ibuf_rxp_flush;
  logic         [NUM_VCS-1:0] ibuf_rxp_credit;
  logic         [NUM_VCS-1:0] rxp_codec_credit;
  logic                       rxp_codec_port_ready;
  logic                       rxp_port_up;
  rx_write_t                  rxp_ibuf_write;
  port_events_t               rxp_stat_events;
  ecc_word_t                  reference_ecc;

  grm_rxp #(
      .PORT(3)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .codec_rxp_word      (codec_rxp_word),
      .codec_rxp_link_up   (codec_rxp_link_up),
      .cfg_rxp_port_enable (cfg_rxp_port_enable),
      .ibuf_rxp_flush      (ibuf_rxp_flush),
      .ibuf_rxp_credit     (ibuf_rxp_credit),
      .rxp_codec_credit    (rxp_codec_credit),
      .rxp_codec_port_ready(rxp_codec_port_ready),
      .rxp_port_up         (rxp_port_up),
      .rxp_ibuf_write      (rxp_ibuf_write),
      .rxp_stat_events     (rxp_stat_events)
  );

  // Check bits come from the encoder proven in tb_secded
  grm_secded_enc u_reference_enc (
      .word    (rxp_ibuf_write.ecc_word.word),
      .ecc_word(reference_ecc)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Word helpers
  // ==========================================================================
  function automatic logic [7:0] byte_value(input word_t word, input int unsigned k);
    return word.data[8*k+:8];
  endfunction

  function automatic void set_byte(inout word_t word, input int unsigned k, input logic flag,
                                   input logic [7:0] value);
    word.flag[k] = flag;
    word.data[8*k+:8] = value;
  endfunction

  function automatic logic is_end_marker(input word_t word, input int unsigned k);
    return word.flag[k] && (byte_value(word, k) == CTRL_EOP || byte_value(word, k) == CTRL_EEP);
  endfunction

  function automatic logic holds_end_marker(input word_t word);
    for (int unsigned k = 0; k < BYTES_W; k++) begin
      if (is_end_marker(word, k)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic word_t eep_only_word();
    word_t word;
    for (int unsigned k = 0; k < BYTES_W; k++) set_byte(word, k, 1'b1, CTRL_FILL);
    set_byte(word, 0, 1'b1, CTRL_EEP);
    return word;
  endfunction

  // Walks the bytes in order. A packet word is data bytes, then an optional
  // end marker followed by FILL only. The first byte breaking that is bad.
  typedef struct {
    word_t       word;
    logic        framing_error;
    logic        tail;
    logic        eep;
    int unsigned stop;
  } checked_t;

  function automatic checked_t check_framing(input word_t word);
    checked_t result;
    int       end_position;
    int       bad_position;
    end_position = -1;
    bad_position = -1;
    for (int unsigned k = 0; k < BYTES_W && bad_position < 0; k++) begin
      if (end_position < 0) begin
        if (!word.flag[k]) continue;
        if (is_end_marker(word, k)) end_position = k;
        else bad_position = k;
      end else if (!word.flag[k] || byte_value(word, k) != CTRL_FILL) begin
        bad_position = k;
      end
    end
    result.word = word;
    result.framing_error = bad_position >= 0;
    if (!result.framing_error) begin
      result.tail = end_position >= 0;
      result.stop = result.tail ? end_position : 0;
      result.eep  = result.tail && byte_value(word, result.stop) == CTRL_EEP;
    end else begin
      result.tail = 1'b1;
      result.eep  = 1'b1;
      result.stop = end_position >= 0 ? end_position : bad_position;
      set_byte(result.word, result.stop, 1'b1, CTRL_EEP);
      for (int unsigned k = result.stop + 1; k < BYTES_W; k++) begin
        set_byte(result.word, k, 1'b1, CTRL_FILL);
      end
    end
    return result;
  endfunction

  // ==========================================================================
  // Codec: packet source per VC
  // ==========================================================================
  int unsigned words_left      [NUM_VCS];
  int unsigned end_position    [NUM_VCS];
  int unsigned codec_credits   [NUM_VCS];
  int unsigned corrupted_words;

  function automatic word_t next_word(input int unsigned vc);
    word_t       word;
    logic        last;
    int unsigned kind;
    int unsigned k;
    if (words_left[vc] == 0) begin
      words_left[vc] = $urandom_range(MAX_PACKET_WORDS, 1);
      if (words_left[vc] == 1 && $urandom_range(ODDS_EMPTY - 1) != 0) begin
        end_position[vc] = $urandom_range(BYTES_W - 1, 1);
      end else begin
        end_position[vc] = $urandom_range(BYTES_W - 1);
      end
    end
    last = words_left[vc] == 1;
    words_left[vc]--;
    word.data = {$urandom(), $urandom()};
    word.flag = '0;
    if (last) begin
      set_byte(word, end_position[vc], 1'b1, $urandom_range(ODDS_EEP - 1
               ) == 0 ? CTRL_EEP : CTRL_EOP);
      for (k = end_position[vc] + 1; k < BYTES_W; k++) set_byte(word, k, 1'b1, CTRL_FILL);
    end
    if ($urandom_range(ODDS_CORRUPT - 1) == 0) begin
      corrupted_words++;
      kind = $urandom_range(4);
      k = $urandom_range(BYTES_W - 1);
      case (kind)
        0: set_byte(word, k, 1'b1, 8'($urandom_range(255, 3)));
        1: if (!last || k < end_position[vc]) set_byte(word, k, 1'b1, CTRL_FILL);
        2: if (last && k > end_position[vc]) set_byte(word, k, 1'b0, 8'($urandom()));
        3: if (last && k > end_position[vc]) set_byte(word, k, 1'b1, CTRL_EOP);
        default: for (k = 0; k < BYTES_W; k++) set_byte(word, k, 1'b1, CTRL_FILL);
      endcase
    end
    return word;
  endfunction

  // ==========================================================================
  // Reference model of the receive port
  // ==========================================================================
  logic                       model_ready;
  logic                       model_up;
  logic         [NUM_VCS-1:0] model_open;
  logic         [NUM_VCS-1:0] model_discard;
  logic                       model_in_valid;
  logic                       model_in_credit;
  int unsigned                model_in_vc;
  word_t                      model_in_word;
  port_events_t               model_events;

  // ibuf side: words reserved by issued credits, and buffered words
  int unsigned                ibuf_reserved       [NUM_VCS];
  int unsigned                ibuf_occupancy      [NUM_VCS];
  int unsigned                ibuf_limit          [NUM_VCS];

  int unsigned                cycle;
  int unsigned                last_write_cycle;
  int unsigned                down_cycles;
  int unsigned                reset_cycles;
  logic                       port_up_prev;
  logic                       traffic;
  logic                       credit_hold;

  int unsigned                count_writes;
  int unsigned                count_packets;
  int unsigned                count_framing;
  int unsigned                count_empty;
  int unsigned                count_credit_errors;
  int unsigned                count_error_closes;
  int unsigned                count_down_closes;
  int unsigned                count_discarded;
  int unsigned                count_port_downs;
  int unsigned                count_void;
  int unsigned                count_late_words;
  int unsigned                count_resets;

  task automatic fail(input string message);
    $fatal(1, "cycle %0d: %s", cycle, message);
  endtask

  // Expected write of this cycle, and the model state after it
  task automatic model_cycle(output rx_write_t expected, output port_events_t events,
                             output logic close);
    checked_t    checked;
    int unsigned vc;
    expected = '0;
    events = '0;
    close = 1'b0;
    if (model_in_valid) begin
      vc = model_in_vc;
      if (!model_up) count_late_words++;
      if (!model_in_credit) begin
        events.err_credit = 1'b1;
        count_credit_errors++;
        if (model_open[vc]) begin
          expected.valid = 1'b1;
          expected.vc = VC_W'(vc);
          expected.ecc_word.word = eep_only_word();
          expected.tail = 1'b1;
          model_open[vc] = 1'b0;
          expected.close = 1'b1;
          close = 1'b1;
          count_error_closes++;
        end
        model_discard[vc] = !holds_end_marker(model_in_word);
      end else if (model_discard[vc]) begin
        model_discard[vc] = !holds_end_marker(model_in_word);
        count_discarded++;
      end else begin
        checked = check_framing(model_in_word);
        if (!model_open[vc] && checked.tail && checked.stop == 0) begin
          events.err_framing = 1'b1;
          count_empty++;
        end else begin
          expected.valid = 1'b1;
          expected.vc = VC_W'(vc);
          expected.ecc_word.word = checked.word;
          expected.head = !model_open[vc];
          expected.tail = checked.tail;
          expected.tail_past0 = checked.tail && checked.stop != 0;
          model_open[vc] = !checked.tail;
        end
        if (checked.framing_error) begin
          events.err_framing = 1'b1;
          count_framing++;
        end
        model_discard[vc] = checked.framing_error && !holds_end_marker(model_in_word);
      end
    end else if (!model_up) begin
      // Open packets are ended lowest VC first, one a cycle
      for (int k = NUM_VCS - 1; k >= 0; k--) if (model_open[k]) vc = k;
      if (model_open != '0) begin
        expected.valid = 1'b1;
        expected.vc = VC_W'(vc);
        expected.ecc_word.word = eep_only_word();
        expected.tail = 1'b1;
        model_open[vc] = 1'b0;
        expected.close = 1'b1;
        close = 1'b1;
        count_down_closes++;
      end
    end
    if (!model_up) model_discard = '0;
    expected.addr_byte = expected.ecc_word.word.data[7:0];
    if (expected.valid && expected.tail) begin
      events.rx_packet = 1'b1;
      events.rx_vc = expected.vc;
      events.rx_eep = check_framing(expected.ecc_word.word).eep;
      count_packets++;
    end
  endtask

  // ==========================================================================
  // Per-cycle check and stimulus, at the falling edge
  // ==========================================================================
  task automatic step();
    rx_write_t    expected;
    port_events_t events;
    logic         close;
    logic         codec_up;
    logic         send;
    logic         send_bad;
    int unsigned  vc;
    int unsigned  start;

    // Port state and credits
    if (rxp_codec_port_ready !== model_ready) fail("port_ready differs from the model");
    if (rxp_port_up !== model_up) fail($sformatf("port_up %b, model %b", rxp_port_up, model_up));
    if (rxp_codec_credit != '0 && !rxp_port_up) fail("credit pulse while down");
    if (rxp_stat_events !== model_events) begin
      fail($sformatf("events %p, expected %p", rxp_stat_events, model_events));
    end

    // Write to ibuf
    model_cycle(expected, events, close);
    if (rxp_ibuf_write.valid !== expected.valid) begin
      fail($sformatf("write valid %b, expected %b", rxp_ibuf_write.valid, expected.valid));
    end
    if (expected.valid) begin
      if (rxp_ibuf_write.vc !== expected.vc || rxp_ibuf_write.ecc_word.word !== expected.ecc_word.word ||
          rxp_ibuf_write.head !== expected.head || rxp_ibuf_write.tail !== expected.tail ||
          rxp_ibuf_write.tail_past0 !== expected.tail_past0 || rxp_ibuf_write.close !== expected.close ||
          (expected.head && rxp_ibuf_write.addr_byte !== expected.addr_byte)) begin
        fail($sformatf(
             "write vc %0d word %h head %b tail %b past0 %b, expected vc %0d word %h %b %b %b",
             rxp_ibuf_write.vc,
             rxp_ibuf_write.ecc_word.word,
             rxp_ibuf_write.head,
             rxp_ibuf_write.tail,
             rxp_ibuf_write.tail_past0,
             expected.vc,
             expected.ecc_word.word,
             expected.head,
             expected.tail,
             expected.tail_past0
             ));
      end
      if (rxp_ibuf_write.ecc_word.check !== reference_ecc.check) fail("check bits differ");
      count_writes++;
      last_write_cycle = cycle;
      vc = int'(rxp_ibuf_write.vc);
      if (!close) begin
        if (ibuf_reserved[vc] == 0) fail($sformatf("write on VC %0d without a reserved word", vc));
        ibuf_reserved[vc]--;
        ibuf_occupancy[vc]++;
      end
    end
    model_events = events;

    // Credits held by the codec never exceed the words ibuf reserved
    if (rxp_port_up && rxp_codec_port_ready && codec_rxp_link_up) begin
      for (int unsigned k = 0; k < NUM_VCS; k++) begin
        if (codec_credits[k] > ibuf_reserved[k]) begin
          fail($sformatf(
               "VC %0d: codec holds %0d credits for %0d reserved words",
               k,
               codec_credits[k],
               ibuf_reserved[k]
               ));
        end
      end
    end

    // Reset of the port alone, ibuf is reset with it
    if (reset_cycles != 0) begin
      reset_cycles--;
      if (reset_cycles == 0) rst_n = 1'b1;
    end else if (traffic && $urandom_range(ODDS_RESET - 1) == 0) begin
      rst_n = 1'b0;
      reset_cycles = $urandom_range(4, 1);
      count_resets++;
      ibuf_occupancy = '{default: 0};
    end

    // Link, enable and flush
    if (down_cycles != 0) begin
      down_cycles--;
      if (down_cycles == 0) begin
        codec_rxp_link_up = 1'b1;
        cfg_rxp_port_enable = 1'b1;
        ibuf_rxp_flush = 1'b0;
      end
    end else if (traffic && $urandom_range(ODDS_PORT_DOWN - 1) == 0) begin
      count_port_downs++;
      down_cycles = $urandom_range(3) == 0 ? 1 : $urandom_range(40, 1);
      case ($urandom_range(
          2
      ))
        0:       codec_rxp_link_up = 1'b0;
        1:       cfg_rxp_port_enable = 1'b0;
        default: ibuf_rxp_flush = 1'b1;
      endcase
    end

    // ibuf: one buffered word leaves per cycle, credits follow free space.
    // As in ibuf, a credit is issued on the port state of the cycle before
    // and forgotten with the rest at the end of a cycle with the port down.
    vc = $urandom_range(NUM_VCS - 1);
    if (ibuf_occupancy[vc] != 0 && $urandom_range(3) != 0 && !credit_hold) ibuf_occupancy[vc]--;
    for (int unsigned k = 0; k < NUM_VCS; k++) begin
      ibuf_rxp_credit[k] = port_up_prev && rst_n && !credit_hold &&
          ibuf_reserved[k] + ibuf_occupancy[k] < ibuf_limit[k] && $urandom_range(2) != 0;
      if (ibuf_rxp_credit[k]) ibuf_reserved[k]++;
    end
    if (!rxp_port_up || !rst_n) ibuf_reserved = '{default: 0};
    port_up_prev = rxp_port_up && rst_n;

    // Codec: a word on a VC with credit, or now and then one without
    codec_up = codec_rxp_link_up && rxp_codec_port_ready;
    send = 1'b0;
    send_bad = 1'b0;
    vc = 0;
    start = $urandom_range(NUM_VCS - 1);
    if (codec_up && traffic && $urandom_range(9) != 0) begin
      if ($urandom_range(ODDS_CREDIT_ERROR - 1) == 0) begin
        for (int unsigned k = 0; k < NUM_VCS && !send_bad; k++) begin
          vc = (start + k) % NUM_VCS;
          send_bad = codec_credits[vc] == 0 && !rxp_codec_credit[vc];
        end
      end else begin
        for (int unsigned k = 0; k < NUM_VCS && !send; k++) begin
          vc   = (start + k) % NUM_VCS;
          send = codec_credits[vc] != 0;
        end
      end
    end
    codec_rxp_word = '0;
    if (send || send_bad) begin
      codec_rxp_word.valid = 1'b1;
      codec_rxp_word.vc = VC_W'(vc);
      codec_rxp_word.word = next_word(vc);
      if (!send_bad) codec_credits[vc]--;
    end else begin
      codec_rxp_word.vc   = VC_W'($urandom());
      codec_rxp_word.word = WORD_W'({$urandom(), $urandom(), $urandom()});
      // A word in a cycle with the port down is void
      if (!codec_up && traffic && $urandom_range(ODDS_VOID - 1) == 0) begin
        codec_rxp_word.valid = 1'b1;
        count_void++;
      end
    end

    // Next state of the model input register and port
    model_in_valid = codec_rxp_word.valid && model_up && codec_rxp_link_up;
    model_in_vc = int'(codec_rxp_word.vc);
    model_in_word = codec_rxp_word.word;
    model_in_credit = !send_bad;
    model_up = cfg_rxp_port_enable && !ibuf_rxp_flush && codec_rxp_link_up &&
        (model_up || model_open == '0);
    model_ready = cfg_rxp_port_enable && !ibuf_rxp_flush;
    if (!rst_n) begin
      model_in_valid = 1'b0;
      model_up = 1'b0;
      model_ready = 1'b0;
      model_open = '0;
      model_discard = '0;
      model_events = '0;
    end

    // The codec drops its credits and packet in progress while the port is down
    for (int unsigned k = 0; k < NUM_VCS; k++) begin
      if (!codec_up) begin
        codec_credits[k] = 0;
        words_left[k] = 0;
      end else begin
        codec_credits[k] += int'(rxp_codec_credit[k]);
      end
    end

    if (traffic && cycle - last_write_cycle > STALL_LIMIT) fail("no write for too long");
    cycle++;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_n = 1'b0;
    codec_rxp_word = '0;
    codec_rxp_link_up = 1'b1;
    cfg_rxp_port_enable = 1'b1;
    ibuf_rxp_flush = 1'b0;
    ibuf_rxp_credit = '0;
    model_ready = 1'b0;
    model_up = 1'b0;
    model_open = '0;
    model_discard = '0;
    model_in_valid = 1'b0;
    model_in_credit = 1'b0;
    model_in_vc = 0;
    model_in_word = '0;
    model_events = '0;
    cycle = 0;
    last_write_cycle = 0;
    down_cycles = 0;
    reset_cycles = 0;
    port_up_prev = 1'b0;
    count_void = 0;
    count_late_words = 0;
    count_resets = 0;
    traffic = 1'b1;
    credit_hold = 1'b0;
    corrupted_words = 0;
    for (int unsigned k = 0; k < NUM_VCS; k++) begin
      words_left[k] = 0;
      end_position[k] = 0;
      codec_credits[k] = 0;
      ibuf_reserved[k] = 0;
      ibuf_occupancy[k] = 0;
      ibuf_limit[k] = k == 0 ? 1 : $urandom_range(16 + 112, 2);
    end

    repeat (4) @(negedge clk);
    if (rxp_codec_port_ready !== 1'b0 || rxp_port_up !== 1'b0 || rxp_codec_credit !== '0) begin
      fail("port active in reset");
    end
    rst_n = 1'b1;

    while (cycle < TRAFFIC_CYCLES) begin
      step();
      @(negedge clk);
    end

    // Drain: no words, the port stays up, every owed credit reaches the codec
    traffic = 1'b0;
    while (down_cycles != 0 || reset_cycles != 0 || cycle < TRAFFIC_CYCLES + DRAIN_CYCLES) begin
      step();
      @(negedge clk);
    end
    // Credits still on their way reach the codec
    credit_hold = 1'b1;
    repeat (8) begin
      step();
      @(negedge clk);
    end
    if (!rxp_port_up) fail("port down after the drain");
    for (int unsigned k = 0; k < NUM_VCS; k++) begin
      if (codec_credits[k] != ibuf_reserved[k]) begin
        fail($sformatf(
             "VC %0d: codec holds %0d credits, ibuf reserved %0d",
             k,
             codec_credits[k],
             ibuf_reserved[k]
             ));
      end
    end

    $display("tb_rxp: %0d writes, %0d packets, %0d corrupted words, %0d framing errors",
             count_writes, count_packets, corrupted_words, count_framing);
    $display("tb_rxp: %0d empty, %0d credit errors, %0d error closes, %0d down closes",
             count_empty, count_credit_errors, count_error_closes, count_down_closes);
    $display("tb_rxp: %0d discarded, %0d port downs, seed %0d", count_discarded, count_port_downs,
             seed);
    $display("tb_rxp: %0d void words, %0d words written after a fall, %0d resets", count_void,
             count_late_words, count_resets);
    if (count_framing == 0 || count_empty == 0 || count_credit_errors == 0 ||
        count_error_closes == 0 || count_down_closes == 0 || count_discarded == 0 ||
        count_port_downs == 0 || count_void == 0 || count_late_words == 0 || count_resets == 0)
    begin
      fail("a rule was never exercised");
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #((TRAFFIC_CYCLES + DRAIN_CYCLES + 10_000) * 10);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
