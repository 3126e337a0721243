// ============================================================================
// test_close_promote.svh : sink close of a next connection at its promotion
// ============================================================================

// Included in grm_tb_top.

// <s,w> sends a 512-byte packet to path address 2 and then a short packet to
// port k, whose codec gives <k,w> no credit. The short packet is granted
// <k,w> as the next connection of <s,w> while the long one is still open,
// and a packet of <r,w> to port k queues behind it. The sink timer of port k
// closes the short packet's branch about when its connection becomes
// current. It must end once with one EEP, the rival packet as its own timer
// decides, and nothing else may end on <k,w>.
localparam int PROMOTE_FIRST    = 2;
localparam int PROMOTE_FREE     = 4;
localparam int PROMOTE_LA_MCAST = 122;

localparam int unsigned PROMOTE_FIRST_BYTES = 512;
localparam int unsigned PROMOTE_NEXT_BYTES  = 42;
localparam int unsigned PROMOTE_RIVAL_BYTES = 25;
localparam int unsigned PROMOTE_LAG         = 3;

// A primed sink first takes two words of the rival input on <k,w>, which
// use up its credits, and keeps two credits on its other VCs
localparam int unsigned PROMOTE_PRIME_BYTES = 16;
localparam int unsigned PROMOTE_PRIME_WORDS = 2;

// Late credits come back long after the release bound of either packet
localparam int unsigned PROMOTE_LATE = 60;

// With short_by set, port 2 holds back that many output words of the long
// packet and gives them back offset cycles after the long tail came in, the
// input word offset places earlier when offset is negative. Otherwise port
// 2's codec has the given depth and drain. The next packet is always queued
// right behind the long one. Early credits come back give_back cycles after
// the long tail came in.
typedef struct {
  int          source;
  int          vc;
  int          sink;
  int          rival;
  int unsigned next_bytes;
  bit          mcast;
  bit          prime;
  bit          paced;
  int unsigned short_by;
  int          offset;
  int unsigned first_depth;
  int unsigned first_drain;
  int unsigned limit;
  bit          late;
  int unsigned give_back;
} promote_case_t;

// Phases with credits back early in which the next packet was closed, and
// phases in which the rival then arrived whole
int promote_early_closed = 0;
int promote_rival_whole  = 0;
bit promote_first_plain  = 1'b1;

// ============================================================================
// Helpers
// ============================================================================
function automatic void promote_out_words(input grm_packet sent, input bit deleted,
                                          output word_t words[$]);
  grm_packet branch;
  branch = new();
  branch.bytes = sent.bytes;
  if (deleted) void'(branch.bytes.pop_front());
  branch.end_marker = sent.end_marker;
  branch.build_words();
  words = branch.words;
endfunction

function automatic string promote_end(input bit closed);
  if (closed) return "closed";
  return "whole";
endfunction

// Cycles of the EEP words on <port,vc>
function automatic string promote_eep_cycles(input int port, input int vc);
  string text;
  text = "";
  foreach (close_tx_word[port][vc][k])
    if (close_is_eep(close_tx_word[port][vc][k]))
      text = {text, $sformatf(" %0d", close_tx_at[port][vc][k])};
  if (text == "") return " none";
  return text;
endfunction

// The words of one packet from index at: its output words to its end, or
// a whole number of them followed by an EEP. Returns 0 on anything else.
function automatic bit promote_take(input string what, input string name, input int port,
                                    input int vc, input word_t got[$], inout int at,
                                    input word_t want[$], output bit closed, output int kept);
  closed = 1'b0;
  kept = 0;
  for (int k = 0; k < want.size(); k++) begin
    if (at >= got.size()) begin
      sb.error($sformatf("%s: %s ends on <%0d,%0d> after %0d of %0d words and no EEP", what,
                         name, port, vc, k, want.size()));
      return 1'b0;
    end
    if (got[at] === want[k]) begin
      at++;
      kept++;
      continue;
    end
    if (close_is_eep(got[at])) begin
      at++;
      closed = 1'b1;
      return 1'b1;
    end
    sb.error($sformatf("%s: word %0d on <%0d,%0d> is %h, expected word %0d of the %s, %h",
                       what, at + 1, port, vc, got[at], k + 1, name, want[k]));
    return 1'b0;
  end
  return 1'b1;
endfunction

// Credits back on both ports and the rest delivered
task automatic promote_quiet(input promote_case_t c, input string what);
  grm_port_ctl sink_ctl, first_ctl;
  sink_ctl = port_ctl(c.sink);
  first_ctl = port_ctl(PROMOTE_FIRST);
  sink_ctl.depth[model_out_vc(c.source, c.vc, c.sink)] = 32;
  sink_ctl.drain_pct = 100;
  first_ctl.drain_pct = 100;
  wait_quiet(20000, 40);
  if (model_expect_count() != 0) begin
    void'(model_unmatched_report(10));
    sb.error($sformatf("%s: %0d packet(s) still expected", what, model_expect_count()));
  end
  close_armed = 1'b0;
  sink_ctl.log_rx = 1'b0;
endtask

function automatic string promote_eep_mark(input word_t word);
  if (close_is_eep(word)) return "e";
  return "";
endfunction

function automatic string promote_cycles(input longint at[$], input int first, input int count);
  string text;
  text = "";
  for (int k = first; k < first + count && k < at.size(); k++)
    if (k >= 0) text = {text, $sformatf(" %0d", at[k])};
  return text;
endfunction

// ============================================================================
// sink_close_promotion
// ============================================================================
task automatic promote_phase(input promote_case_t c);
  grm_port_ctl sink_ctl, first_ctl, source_ctl;
  grm_packet first, next, rival, prime;
  int out_sink, out_first, out_free, first_words, first_out, trigger, ahead, prime_before;
  int cuts, eeps, spills_source, spills_rival, tx_model, eep_model, tx_free_model;
  int next_kept, rival_kept, prime_kept, at;
  bit next_closed, rival_closed, prime_closed, staged, released, sink_released, rival_sent;
  logic [31:0] tx_before, eep_before, spill_source_before, spill_rival_before;
  logic [31:0] tx_after, eep_after, spill_source_after, spill_rival_after;
  logic [31:0] tx_free_before, tx_free_after;
  longint first_in, next_in, rival_at, rival_in, first_release, tail_out, release_at;
  longint deadline;
  word_t want[$], want_next[$], want_rival[$], want_prime[$];
  string what, setup, credits, words;

  setup = "unicast";
  if (c.mcast) setup = "multicast";
  if (c.prime) setup = {setup, ", primed"};
  if (!c.paced) setup = {setup, ", unpaced"};
  if (c.short_by != 0)
    setup = {setup, $sformatf(", long tail %0d words short, port 2 released at %0d",
                              c.short_by, c.offset)};
  else if (c.first_depth != 32 || c.first_drain != 100)
    setup = {setup, $sformatf(", port 2 depth %0d drain %0d", c.first_depth, c.first_drain)};
  credits = "credits late";
  if (!c.late) credits = $sformatf("credits at %0d", c.give_back);
  what = $sformatf("sink_close_promotion, <%0d,%0d> to port %0d, %s, sink limit %0d, %s",
                   c.source, c.vc, c.sink, setup, c.limit, credits);
  sink_ctl = port_ctl(c.sink);
  first_ctl = port_ctl(PROMOTE_FIRST);
  source_ctl = port_ctl(c.source);
  out_sink = model_out_vc(c.source, c.vc, c.sink);
  out_first = model_out_vc(c.source, c.vc, PROMOTE_FIRST);
  out_free = model_out_vc(c.source, c.vc, PROMOTE_FREE);
  if (model_out_vc(c.rival, c.vc, c.sink) != out_sink) begin
    sb.error($sformatf("%s: <%0d,%0d> and <%0d,%0d> take different VCs of port %0d", what,
                       c.source, c.vc, c.rival, c.vc, c.sink));
    return;
  end
  prime = new_packet(c.sink, PROMOTE_PRIME_BYTES);
  first = new_packet(PROMOTE_FIRST, PROMOTE_FIRST_BYTES);
  next = new_packet(c.mcast ? PROMOTE_LA_MCAST : c.sink, c.next_bytes);
  rival = new_packet(c.sink, PROMOTE_RIVAL_BYTES + $urandom_range(15));
  first_words = first.words.size();
  prime_before = c.prime ? prime.words.size() : 0;
  promote_out_words(first, 1'b1, want);
  first_out = want.size();

  // sink limit, port k without credit, port 2 short of the long tail
  tmo_set(c.sink, 0, c.limit);
  cfg_commit();
  tmo_clog(c.sink, c.prime ? PROMOTE_PRIME_WORDS : 0);
  if (c.short_by != 0) begin
    tmo_clog(PROMOTE_FIRST, first_out - c.short_by);
    promote_first_plain = 1'b0;
  end else if (c.first_depth != 32 || c.first_drain != 100 || !promote_first_plain) begin
    first_ctl.drain_pct = c.first_drain;
    codec_restart(PROMOTE_FIRST, c.first_depth);
    promote_first_plain = c.first_depth == 32 && c.first_drain == 100;
  end
  source_ctl.pace = c.paced;
  sink_ctl.rx_log.delete();
  sink_ctl.log_rx = 1'b1;

  // baselines
  cuts = model_cut_count();
  eeps = tmo_eeps[c.sink][out_sink];
  spills_source = model_spill_count(c.source, c.vc);
  spills_rival = model_spill_count(c.rival, c.vc);
  tx_model = model_packet_count(PACKETS_TX, c.sink, out_sink);
  eep_model = model_packet_count(PACKETS_TX_EEP, c.sink, out_sink);
  tx_free_model = model_packet_count(PACKETS_TX, PROMOTE_FREE, out_free);
  tmo_read_counter(STAT_TX + 8 * c.sink + out_sink, tx_before);
  tmo_read_counter(STAT_TX + 80 + 8 * c.sink + out_sink, eep_before);
  tmo_read_counter(STAT_TX + 8 * PROMOTE_FREE + out_free, tx_free_before);
  tmo_read_counter(STAT_SPILL + 8 * c.source + c.vc, spill_source_before);
  tmo_read_counter(STAT_SPILL + 8 * c.rival + c.vc, spill_rival_before);

  // the rival input uses up the credits of <k,w>
  close_arm();
  @(negedge clk);
  if (c.prime) begin
    send(c.rival, c.vc, prime);
    close_wait_words(c.sink, out_sink, 1'b1, PROMOTE_PRIME_WORDS, 500);
    repeat (10) @(negedge clk);
  end

  // long packet with the next one queued behind it
  send(c.source, c.vc, first);
  send(c.source, c.vc, next);

  // port 2's release, port k's early credits and the rival head, in cycle order
  released = c.short_by == 0;
  sink_released = c.late;
  rival_sent = 1'b0;
  first_in = -1;
  first_release = -1;
  release_at = -1;
  rival_at = -1;
  ahead = c.offset < 0 ? -c.offset : 0;
  trigger = first_words - 1 - ahead;
  deadline = longint'(tb_cycle) + 3000;
  while (!(released && sink_released && rival_sent) && longint'(tb_cycle) < deadline) begin
    if (first_in < 0 && close_rx_at[c.source][c.vc].size() >= first_words) begin
      first_in = close_rx_at[c.source][c.vc][first_words-1];
      if (!c.late) release_at = first_in + longint'(c.give_back);
    end
    if (first_release < 0 && c.short_by != 0 && close_rx_at[c.source][c.vc].size() > trigger)
      first_release = close_rx_at[c.source][c.vc][trigger] + (c.offset > 0 ? c.offset : 0);
    if (!released && first_release >= 0 && longint'(tb_cycle) >= first_release) begin
      first_ctl.depth[out_first] = first_out;
      released = 1'b1;
    end
    if (!sink_released && release_at >= 0 && longint'(tb_cycle) >= release_at) begin
      sink_ctl.depth[out_sink] = 32;
      sink_released = 1'b1;
    end
    if (rival_at < 0 && close_rx_at[c.source][c.vc].size() > first_words)
      rival_at = close_rx_at[c.source][c.vc][first_words] + PROMOTE_LAG;
    if (!rival_sent && rival_at >= 0 && longint'(tb_cycle) + 1 >= rival_at) begin
      send(c.rival, c.vc, rival);
      rival_sent = 1'b1;
    end
    @(negedge clk);
  end
  close_wait_words(c.rival, c.vc, 1'b0, 1 + prime_before, 200);
  close_wait_words(PROMOTE_FIRST, out_first, 1'b1, first_out, 3000);
  if (!rival_sent || close_rx_at[c.source][c.vc].size() <= first_words ||
      close_rx_at[c.rival][c.vc].size() <= prime_before ||
      close_tx_at[PROMOTE_FIRST][out_first].size() < first_out) begin
    sb.error($sformatf("%s: %0d words in on <%0d,%0d>, %0d on <%0d,%0d>, %0d of the long packet out on <%0d,%0d>",
                       what, close_rx_at[c.source][c.vc].size(), c.source, c.vc,
                       close_rx_at[c.rival][c.vc].size(), c.rival, c.vc,
                       close_tx_at[PROMOTE_FIRST][out_first].size(), PROMOTE_FIRST, out_first));
    promote_quiet(c, what);
    return;
  end
  first_in = close_rx_at[c.source][c.vc][first_words-1];
  next_in = close_rx_at[c.source][c.vc][first_words];
  rival_in = close_rx_at[c.rival][c.vc][prime_before];
  tail_out = close_tx_at[PROMOTE_FIRST][out_first][first_out-1];

  // late credits of port k
  if (c.late) begin
    release_at = tail_out + longint'(PROMOTE_LATE);
    while (longint'(tb_cycle) < release_at) @(negedge clk);
  end
  promote_quiet(c, what);

  // the case: the next head in before the long tail left, <k,w> without credit
  words = "";
  foreach (close_tx_at[c.sink][out_sink][k])
    if (k < 12)
      words = {words, $sformatf(" %0d%s", close_tx_at[c.sink][out_sink][k],
                                promote_eep_mark(close_tx_word[c.sink][out_sink][k]))};
  $display("PROMOTE %s: long tail in %0d, next head in %0d, rival head in %0d, port 2 released %0d, long words out%s, credits from%s, words out%s",
           what, first_in, next_in, rival_in, first_release,
           promote_cycles(close_tx_at[PROMOTE_FIRST][out_first], first_out - 4, 4),
           promote_cycles(close_credit_at[c.sink][out_sink], 0, 1), words);
  staged = 1'b0;
  if (next_in >= tail_out)
    sb.error($sformatf("%s: next head in %0d, not before the long tail out in %0d", what,
                       next_in, tail_out));
  else if (close_count_before(close_credit_at[c.sink][out_sink], release_at) != 0)
    sb.error($sformatf("%s: %0d credits given on <%0d,%0d> before cycle %0d", what,
                       close_count_before(close_credit_at[c.sink][out_sink], release_at), c.sink,
                       out_sink, release_at));
  else if (c.prime && close_count_before(close_tx_at[c.sink][out_sink], next_in) !=
           int'(PROMOTE_PRIME_WORDS))
    sb.error($sformatf("%s: %0d words out on <%0d,%0d> before the next head, expected the %0d of the priming packet",
                       what, close_count_before(close_tx_at[c.sink][out_sink], next_in), c.sink,
                       out_sink, PROMOTE_PRIME_WORDS));
  else
    staged = 1'b1;

  // port 2 and the free port: whole packets
  close_check_words(what, PROMOTE_FIRST, out_first, want);
  if (c.mcast) begin
    promote_out_words(next, 1'b0, want);
    close_check_words(what, PROMOTE_FREE, out_free, want);
  end

  // port k: the next packet, then the rival, each ended once
  promote_out_words(next, 1'b1, want_next);
  promote_out_words(rival, 1'b1, want_rival);
  promote_out_words(prime, 1'b1, want_prime);
  at = 0;
  prime_closed = 1'b0;
  if (c.prime && (!promote_take(what, "priming packet", c.sink, out_sink,
                                close_tx_word[c.sink][out_sink], at, want_prime, prime_closed,
                                prime_kept) || prime_closed)) begin
    sb.error($sformatf("%s: priming packet not whole on <%0d,%0d>", what, c.sink, out_sink));
    next_closed = 1'b0;
    rival_closed = 1'b0;
  end else if (promote_take(what, "next packet", c.sink, out_sink,
                            close_tx_word[c.sink][out_sink], at, want_next, next_closed,
                            next_kept) &&
               promote_take(what, "rival packet", c.sink, out_sink,
                            close_tx_word[c.sink][out_sink], at, want_rival, rival_closed,
                            rival_kept)) begin
    if (at < close_tx_word[c.sink][out_sink].size() &&
        close_is_eep(close_tx_word[c.sink][out_sink][at]))
      sb.error($sformatf("%s: %0d words on <%0d,%0d> after both packets ended, the first an extra EEP",
                         what, close_tx_word[c.sink][out_sink].size() - at, c.sink, out_sink));
    else if (at < close_tx_word[c.sink][out_sink].size())
      sb.error($sformatf("%s: %0d words on <%0d,%0d> after both packets ended, the first %h",
                         what, close_tx_word[c.sink][out_sink].size() - at, c.sink, out_sink,
                         close_tx_word[c.sink][out_sink][at]));
    $display("PROMOTE %s: next packet %s after %0d words, rival %s after %0d words", what,
             promote_end(next_closed), next_kept, promote_end(rival_closed), rival_kept);
    if (c.late && (!next_closed || next_kept != 0 || !rival_closed || rival_kept != 0))
      sb.error($sformatf("%s: next packet %s after %0d words and rival %s after %0d words, expected both closed before any word",
                         what, promote_end(next_closed), next_kept,
                         promote_end(rival_closed), rival_kept));
    if (staged && next_closed && !c.late) promote_early_closed++;
    if (staged && next_closed && !rival_closed) promote_rival_whole++;
  end else begin
    next_closed = 1'b0;
    rival_closed = 1'b0;
  end

  // model against the pins, and the counters against the model
  tmo_check_cuts(what, cuts, int'(next_closed) + int'(rival_closed));
  pipe_check_eep_count(what, c.sink, out_sink, eeps, int'(next_closed) + int'(rival_closed));
  if (model_spill_count(c.source, c.vc) - spills_source != int'(next_closed) ||
      model_spill_count(c.rival, c.vc) - spills_rival != int'(rival_closed))
    sb.error($sformatf("%s: model counts %0d and %0d spilled packets on <%0d,%0d> and <%0d,%0d>, expected %0d and %0d",
                       what, model_spill_count(c.source, c.vc) - spills_source,
                       model_spill_count(c.rival, c.vc) - spills_rival, c.source, c.vc,
                       c.rival, c.vc, next_closed, rival_closed));
  tx_model = model_packet_count(PACKETS_TX, c.sink, out_sink) - tx_model;
  eep_model = model_packet_count(PACKETS_TX_EEP, c.sink, out_sink) - eep_model;
  tx_free_model = model_packet_count(PACKETS_TX, PROMOTE_FREE, out_free) - tx_free_model;
  if (tx_model != 2 + int'(c.prime) || eep_model != int'(next_closed) + int'(rival_closed))
    sb.error($sformatf("%s: model counts %0d packets sent on <%0d,%0d> and %0d with EEP, expected %0d and %0d",
                       what, tx_model, c.sink, out_sink, eep_model, 2 + int'(c.prime),
                       int'(next_closed) + int'(rival_closed)));
  tmo_read_counter(STAT_TX + 8 * c.sink + out_sink, tx_after);
  tmo_read_counter(STAT_TX + 80 + 8 * c.sink + out_sink, eep_after);
  tmo_read_counter(STAT_TX + 8 * PROMOTE_FREE + out_free, tx_free_after);
  tmo_read_counter(STAT_SPILL + 8 * c.source + c.vc, spill_source_after);
  tmo_read_counter(STAT_SPILL + 8 * c.rival + c.vc, spill_rival_after);
  if (tx_after - tx_before != 32'(tx_model) || eep_after - eep_before != 32'(eep_model))
    sb.error($sformatf("%s: <%0d,%0d> counted %0d packets sent and %0d with EEP, model %0d and %0d",
                       what, c.sink, out_sink, tx_after - tx_before, eep_after - eep_before,
                       tx_model, eep_model));
  if (tx_free_after - tx_free_before != 32'(tx_free_model) ||
      tx_free_model != int'(c.mcast))
    sb.error($sformatf("%s: <%0d,%0d> counted %0d packets sent, model %0d, expected %0d", what,
                       PROMOTE_FREE, out_free, tx_free_after - tx_free_before, tx_free_model,
                       int'(c.mcast)));
  if (spill_source_after - spill_source_before !=
      32'(model_spill_count(c.source, c.vc) - spills_source) ||
      spill_rival_after - spill_rival_before !=
      32'(model_spill_count(c.rival, c.vc) - spills_rival))
    sb.error($sformatf("%s: spill counters of <%0d,%0d> and <%0d,%0d> went up by %0d and %0d, model %0d and %0d",
                       what, c.source, c.vc, c.rival, c.vc,
                       spill_source_after - spill_source_before,
                       spill_rival_after - spill_rival_before,
                       model_spill_count(c.source, c.vc) - spills_source,
                       model_spill_count(c.rival, c.vc) - spills_rival));

  source_ctl.pace = 1'b1;
  tmo_set(c.sink, 0, 0);
  cfg_commit();
endtask

task automatic test_sink_close_promotion();
  int unsigned limits[3] = '{1, 2, 3};
  int          vcs[3] = '{1, 3, 6};
  int unsigned give_back[5] = '{2, 4, 6, 8, 10};
  promote_case_t c;
  int phase;

  // every phase is reported, so the run goes on past a failed one
  if (sb.max_errors < 100) sb.max_errors = 100;
  cfg_route(PROMOTE_LA_MCAST, (1 << 1) | (1 << PROMOTE_FREE), MODE_MCAST, 1 << 1);
  cfg_commit();

  // <5,5> with the rival on port 6, port 2 taking the long packet whole
  c = '{source: 5, vc: 5, sink: 5, rival: 6, next_bytes: 51, mcast: 1'b0, prime: 1'b0,
        paced: 1'b1, short_by: 0, offset: 0, first_depth: 32, first_drain: 100, limit: 1,
        late: 1'b1, give_back: 0};
  promote_phase(c);

  // <1,w> after a packet of <2,w> used the credits of <1,w>, 64 credits on
  // port 2 for the long packet
  phase = 0;
  foreach (limits[i])
    foreach (vcs[j])
      for (int late = 1; late >= 0; late--) begin
        c = '{source: 1, vc: vcs[j], sink: 1, rival: 2, next_bytes: PROMOTE_NEXT_BYTES,
              mcast: 1'b0, prime: 1'b1, paced: 1'b1, short_by: 0, offset: 0, first_depth: 64,
              first_drain: 0, limit: limits[i], late: late[0],
              give_back: give_back[phase % 5]};
        promote_phase(c);
        phase++;
      end

  // the long tail held for its last three credits around the next head
  for (int offset = -3; offset <= 5; offset++) begin
    c = '{source: 1, vc: vcs[phase % 3], sink: 1, rival: 2, next_bytes: PROMOTE_NEXT_BYTES,
          mcast: 1'b0, prime: 1'b0, paced: 1'b0, short_by: 3, offset: offset, first_depth: 32,
          first_drain: 100, limit: 1, late: offset >= -1, give_back: give_back[phase % 5]};
    promote_phase(c);
    phase++;
  end
  for (int i = 1; i < 3; i++)
    for (int offset = -2; offset <= 4; offset += 2) begin
      c = '{source: 1, vc: vcs[phase % 3], sink: 1, rival: 2, next_bytes: PROMOTE_NEXT_BYTES,
            mcast: 1'b0, prime: 1'b0, paced: 1'b0, short_by: 3, offset: offset,
            first_depth: 32, first_drain: 100, limit: limits[i], late: 1'b1, give_back: 0};
      promote_phase(c);
      phase++;
    end

  // a multicast next packet on <1,2>, its branch to port 4 whole
  for (int late = 1; late >= 0; late--) begin
    c = '{source: 1, vc: 2, sink: 1, rival: 2, next_bytes: PROMOTE_NEXT_BYTES, mcast: 1'b1,
          prime: 1'b1, paced: 1'b1, short_by: 0, offset: 0, first_depth: 64, first_drain: 0,
          limit: 1, late: late[0], give_back: give_back[phase % 5]};
    promote_phase(c);
    phase++;
  end
  for (int offset = -2; offset <= 4; offset++) begin
    c = '{source: 1, vc: 2, sink: 1, rival: 2, next_bytes: PROMOTE_NEXT_BYTES, mcast: 1'b1,
          prime: 1'b0, paced: 1'b0, short_by: 3, offset: offset, first_depth: 32,
          first_drain: 100, limit: 1, late: 1'b1, give_back: 0};
    promote_phase(c);
    phase++;
  end

  codec_restart(1, 32);
  codec_restart(5, 32);
  c.sink = PROMOTE_FIRST;
  port_ctl(c.sink).drain_pct = 100;
  codec_restart(PROMOTE_FIRST, 32);
  $display("PROMOTE: next packet closed in %0d phases with credits early, rival whole after it in %0d phases",
           promote_early_closed, promote_rival_whole);
  if (promote_early_closed == 0)
    sb.error("sink_close_promotion: no phase with credits early closed the next packet");
  tmo_check_spills("sink_close_promotion");
  fault_counters("sink_close_promotion");
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_close_promote_test(input string name, output bit handled);
  handled = 1'b1;
  case (name)
    "sink_close_promotion": test_sink_close_promotion();
    default:                handled = 1'b0;
  endcase
endtask
