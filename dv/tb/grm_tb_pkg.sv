// ============================================================================
// grm_tb_pkg.sv : testbench types, model imports and codec control
// ============================================================================

package grm_tb_pkg;

  import grm_pkg::*;

  // ==========================================================================
  // Sizes and constants
  // ==========================================================================
  localparam int unsigned MAX_BYTES = 4096;
  typedef byte unsigned byte_buf_t[MAX_BYTES];

  localparam int CHECK_OK         = 0;
  localparam int CHECK_UNEXPECTED = 1;
  localparam int CHECK_MISMATCH   = 2;
  localparam int CHECK_ORDER      = 3;
  localparam int CHECK_WRONG_VC   = 4;

  localparam int COUNT_ACCEPTED    = 0;
  localparam int COUNT_SPILLED     = 1;
  localparam int COUNT_FRAMING     = 2;
  localparam int COUNT_EMPTY       = 3;
  localparam int COUNT_TO_CFG      = 4;
  localparam int COUNT_FLUSHED     = 5;
  localparam int COUNT_MATCHED     = 6;
  localparam int COUNT_OUTSTANDING = 7;
  localparam int COUNT_CLOSED      = 8;
  localparam int COUNT_CREDIT      = 9;
  localparam int COUNT_EQUAL       = 10;

  // Line rate of 156.25 M 32-bit slots per second against 96 MHz, kept as
  // 15625 units per cycle with 9600 units to the slot
  localparam int unsigned PACE_PER_CYCLE = 15625;
  localparam int unsigned PACE_PER_SLOT  = 9600;
  localparam int unsigned PACE_CAP       = 4 * PACE_PER_SLOT;

  // A word ending in its first four bytes takes one 32-bit line slot
  function automatic int unsigned word_slots(word_t word);
    for (int unsigned k = 0; k < BYTES_W; k++)
      if (word.flag[k]) return (k + 1 > 4) ? 2 : 1;
    return 2;
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================
  import "DPI-C" function void model_reset();
  import "DPI-C" function int model_set_vn(int port, int vc, int vn, int valid);
  import "DPI-C" function int model_set_route(int la, int ports, int mode, int del_mask);
  import "DPI-C" function int model_set_port_enable(int port, int enable);
  import "DPI-C" function void model_commit();
  import "DPI-C" function void model_set_link(int port, int up);
  import "DPI-C" function void model_set_uncertain(int port, int on);
  import "DPI-C" function int model_vn_inv(int port, int vn);
  import "DPI-C" function int model_out_vc(int in_port, int in_vc, int out_port);
  import "DPI-C" function int model_port_enabled(int port);
  import "DPI-C" function int model_flush_expected(int port);
  import "DPI-C" function void model_input_word(int port, int vc, longint unsigned data, int flag);
  import "DPI-C" function void model_input_packet(int port, int vc, input byte unsigned bytes[],
                                                  int len, int end_marker);
  import "DPI-C" function void model_input_credit_error(int port, int vc, longint unsigned data,
                                                        int flag);
  import "DPI-C" function void model_input_close(int port, int vc);
  import "DPI-C" function void model_input_port_down(int port);
  import "DPI-C" function void model_set_order(int port, int vc, int key);
  import "DPI-C" function int model_check_output(int port, int vc, input byte unsigned bytes[],
                                                 int len, int end_marker);
  import "DPI-C" function string model_message();
  import "DPI-C" function int model_matched_input();
  import "DPI-C" function void model_flush_output(int port);
  import "DPI-C" function void model_loosen_output(int port);
  import "DPI-C" function int model_output_lost(int port, int vc, input byte unsigned bytes[],
                                                int len);
  import "DPI-C" function int model_reroute(int port, int vc);
  import "DPI-C" function int model_expect_count();
  import "DPI-C" function int model_expect_count_port(int port);
  import "DPI-C" function int model_count(int which);
  import "DPI-C" function int model_unmatched_report(int limit);
  import "DPI-C" function void model_void_tail(int port, int vc, int marker);

  // Cycle count, advanced by the testbench top on every rising edge
  longint unsigned tb_cycle = 0;

  // ==========================================================================
  // Packet
  // ==========================================================================
  class grm_packet;
    byte unsigned    bytes[$];
    byte unsigned    end_marker = CTRL_EOP;
    word_t           words[$];
    int              port = -1;
    int              vc = -1;
    longint          first_cycle = -1;
    longint          last_cycle = -1;

    // one word sent without credit once the codec runs out of credit
    bit              overrun = 1'b0;
    bit              overrun_done = 1'b0;

    // Full data words, then the end marker and FILL
    function void build_words();
      int unsigned nwords;
      words.delete();
      nwords = bytes.size() / BYTES_W + 1;
      for (int unsigned w = 0; w < nwords; w++) begin
        word_t word;
        word = '0;
        for (int unsigned k = 0; k < BYTES_W; k++) begin
          int unsigned pos;
          pos = w * BYTES_W + k;
          if (pos < bytes.size()) begin
            word.data[8*k+:8] = bytes[pos];
          end else begin
            word.flag[k]      = 1'b1;
            word.data[8*k+:8] = (pos == bytes.size()) ? end_marker : CTRL_FILL;
          end
        end
        words.push_back(word);
      end
    endfunction

    // Replace one byte of a built word, for framing errors
    function void set_byte(int unsigned word_index, int unsigned pos, bit flag,
                           byte unsigned value);
      words[word_index].flag[pos]        = flag;
      words[word_index].data[8*pos+:8]   = value;
    endfunction

    function string describe();
      return $sformatf("%0d bytes + %s, address %0d", bytes.size(),
                       end_marker == CTRL_EEP ? "EEP" : "EOP",
                       bytes.size() != 0 ? int'(bytes[0]) : -1);
    endfunction
  endclass

  // Packets by tag, to name the source of a packet that fails its check
  grm_packet sent_by_tag[int unsigned];

  // Address byte, then a payload that starts with a 24-bit tag
  function automatic grm_packet make_packet(int unsigned address, int unsigned nbytes,
                                            int unsigned tag);
    grm_packet pkt;
    pkt = new();
    if (nbytes > 0) pkt.bytes.push_back(byte'(address));
    for (int unsigned i = 1; i < nbytes; i++)
      pkt.bytes.push_back(byte'((i < 4) ? tag >> (8 * (i - 1)) : tag * 7 + i * 13 + (i >> 8)));
    pkt.build_words();
    sent_by_tag[tag & 32'hFF_FFFF] = pkt;
    return pkt;
  endfunction

  // ==========================================================================
  // Codec control, one object per port shared with its BFM instance
  // ==========================================================================
  class grm_port_ctl;
    int          port;

    // transmit (into the switch)
    grm_packet   queue[NUM_VCS][$];
    bit          pace = 1'b1;
    longint      packets_sent = 0;
    longint      words_sent = 0;
    longint      packets_aborted = 0;
    longint      words_void = 0;
    longint      overruns = 0;
    longint      slots_sent = 0;
    longint      words_to_address[256];
    grm_packet   last_sent;

    // receive (out of the switch)
    int unsigned depth[NUM_VCS];
    int unsigned drain_pct = 100;
    int unsigned withhold_pct = 0;
    bit          starve[NUM_VCS];
    bit          log_rx = 1'b0;
    grm_packet   rx_log[$];
    longint      packets_received = 0;
    longint      words_received = 0;
    longint      words_on_vc[NUM_VCS];
    longint      words_ignored = 0;
    longint      partial_discarded = 0;
    grm_packet   last_received;

    // link
    bit          link_req = 1'b1;
    bit          busy;

    // packets routed here before a link loss may or may not arrive
    bit          loosen_on_down = 1'b0;

    // a link loss reports the packets whose received part it discards, so
    // that the model counts them as spilled
    bit          report_lost = 1'b0;

    function new(int p);
      port = p;
      foreach (depth[v]) depth[v] = 32;
      foreach (words_to_address[a]) words_to_address[a] = 0;
      foreach (words_on_vc[v]) words_on_vc[v] = 0;
    endfunction

    function void send(int unsigned vc, grm_packet pkt);
      if (pkt.words.size() == 0) pkt.build_words();
      pkt.port = port;
      pkt.vc   = vc;
      queue[vc].push_back(pkt);
    endfunction

    function int unsigned queued();
      int unsigned n = 0;
      foreach (queue[v]) n += queue[v].size();
      return n;
    endfunction

    function void set_depth(int unsigned words);
      foreach (depth[v]) depth[v] = words;
    endfunction
  endclass

  grm_port_ctl port_ctl_h[NUM_PORTS];

  function automatic grm_port_ctl port_ctl(int p);
    if (port_ctl_h[p] == null) port_ctl_h[p] = new(p);
    return port_ctl_h[p];
  endfunction

  `include "grm_source.sv"
  `include "grm_scoreboard.sv"

endpackage
