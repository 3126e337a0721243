// ============================================================================
// test_fall.svh : port falls and aborts at each phase of a packet
// ============================================================================

// Included in grm_tb_top.

localparam int FALL_LA     = 154;
localparam int FALL_SRC    = 1;
localparam int FALL_VC     = 2;
localparam int FALL_SINK   = 6;
localparam int FALL_RIVAL  = 3;
localparam int FALL_DOWN   = 30;
localparam int FALL_BEFORE = 3;
localparam int FALL_AFTER  = 2;

localparam int ABORT_LA_ONE  = 155;
localparam int ABORT_LA_FORK = 156;
localparam int ABORT_SRC     = 1;
localparam int ABORT_VC      = 3;
localparam int ABORT_SINK    = 5;
localparam int ABORT_OTHER   = 7;
localparam int ABORT_LIMIT   = 48;

// ============================================================================
// Fall monitor
// ============================================================================
// Once armed, finds the first cycle in which the watched port is down at its
// codec, counts the words of the watched output VC that the codec received
// before it, and notes a word of that VC on the pins in that cycle.
bit     fall_armed = 1'b0;
int     fall_port;
int     fall_vc;
longint fall_cycle;
int     fall_words;
bit     fall_on_word;
bit     fall_on_end;
longint fall_first_out;
longint fall_last_out;

always @(posedge clk)
  if (fall_armed && fall_cycle < 0) begin
    bit up, watched;
    up = link_up[fall_port] === 1'b1 && port_ready[fall_port] === 1'b1;
    watched = tx_valid[fall_port] === 1'b1 && int'(tx_vc[fall_port]) == fall_vc;
    if (!up) begin
      fall_cycle = longint'(tb_cycle);
      fall_on_word = watched;
      fall_on_end = watched && tx_flag[fall_port] != '0;
    end else if (watched) begin
      fall_words++;
      if (fall_first_out < 0) fall_first_out = longint'(tb_cycle);
      fall_last_out = longint'(tb_cycle);
    end
  end

function automatic void fall_arm(input int port, input int vc);
  fall_port = port;
  fall_vc = vc;
  fall_cycle = -1;
  fall_words = 0;
  fall_on_word = 1'b0;
  fall_on_end = 1'b0;
  fall_first_out = -1;
  fall_last_out = -1;
  fall_armed = 1'b1;
endfunction

// ============================================================================
// Helpers
// ============================================================================
// Cycle count read at a falling edge, where every process of the rising edge
// has run
task automatic fall_wait_until(input longint cycle);
  @(negedge clk);
  while (longint'(tb_cycle) < cycle) @(negedge clk);
endtask

// The port goes down at this falling edge, by its link or by a commit of a
// disable already written to the shadow table
task automatic fall_trigger(input int port, input bit by_disable);
  if (by_disable) cfg_commit();
  else port_ctl(port).link_req = 1'b0;
endtask

task automatic fall_restore(input int port, input bit by_disable);
  repeat (FALL_DOWN) @(posedge clk);
  if (by_disable) begin
    tmo_port_enable(port, 1'b1);
    cfg_commit();
  end else begin
    port_ctl(port).link_req = 1'b1;
  end
  wait_port_up(port, 5000);
endtask

function automatic int fall_words_of(input int unsigned nbytes);
  return int'(nbytes) / 8 + 1;
endfunction

// Cycles from a trigger at a falling edge to the first cycle the port is down
task automatic fall_delay(input int port, input bit by_disable, output longint delay);
  longint start;
  if (by_disable) tmo_port_enable(port, 1'b0);
  model_set_uncertain(port, 1);
  fall_arm(port, 0);
  @(negedge clk);
  start = longint'(tb_cycle);
  fall_trigger(port, by_disable);
  for (int c = 0; c < 200 && fall_cycle < 0; c++) @(posedge clk);
  delay = fall_cycle - start;
  fall_armed = 1'b0;
  fall_restore(port, by_disable);
  model_set_uncertain(port, 0);
  wait_quiet(2000, 50);
  if (fall_cycle < 0)
    sb.error($sformatf("port %0d never went down after its %s", port,
                       by_disable ? "disable" : "link fell"));
endtask

// ============================================================================
// port_fall_sweep
// ============================================================================
// <1,2> sends two packets back to back to port 6, both of one word or both of
// four words, and port 6 falls by its link or by a disable at one cycle of a
// sweep from before the stream's first word out to after its last. The
// monitor gives the words the codec had received when the port fell and the
// word on the pins in that cycle. A packet lost to the fall is counted as
// spilled once, except one that lost only an end word on the pins in the
// cycle the link fell, which the codec voids and the router never discarded.
// Only whole packets count as sent. Packets on the same output VC from the
// stream's VC and from port 3 then arrive whole.
typedef struct {
  int sent;
  int eeps;
  int spills;
  int routing;
} fall_counts_t;

task automatic fall_read(input int out_vc, output fall_counts_t counts);
  logic [31:0] value;
  tmo_read_counter(STAT_TX + 8 * FALL_SINK + out_vc, value);
  counts.sent = int'(value);
  tmo_read_counter(STAT_TX + 80 + 8 * FALL_SINK + out_vc, value);
  counts.eeps = int'(value);
  tmo_read_counter(STAT_SPILL + 8 * FALL_SRC + FALL_VC, value);
  counts.spills = int'(value);
  tmo_read_counter(STAT_PORT + 6 * FALL_SRC + STAT_ROUTING, value);
  counts.routing = int'(value);
endtask

task automatic fall_attempt(input bit by_disable, input int unsigned nbytes, input longint target,
                            input longint delay, inout bit hit[$], input string what);
  grm_packet stream[2];
  fall_counts_t opening, closing;
  int out_vc, rival_vc, words, whole, lost, void_only, loose;
  longint base, send_at;

  out_vc = model_out_vc(FALL_SRC, FALL_VC, FALL_SINK);
  rival_vc = model_out_vc(FALL_RIVAL, FALL_VC, FALL_SINK) == out_vc ? FALL_VC : -1;
  words = fall_words_of(nbytes);
  fall_read(out_vc, opening);
  pipe_log(1 << FALL_SINK, 1'b1);
  if (by_disable) tmo_port_enable(FALL_SINK, 1'b0);
  model_set_uncertain(FALL_SINK, 1);
  port_ctl_h[FALL_SINK].report_lost = 1'b1;

  // Stream handed to the codec at a falling edge and the fall timed from
  // there. A trigger that must come first holds the stream back.
  foreach (stream[i]) stream[i] = new_packet(FALL_LA, nbytes);
  send_at = target < delay ? 1 + delay - target : 1;
  fall_arm(FALL_SINK, out_vc);
  @(negedge clk);
  base = longint'(tb_cycle) + send_at;
  fork
    begin
      fall_wait_until(base);
      foreach (stream[i]) send(FALL_SRC, FALL_VC, stream[i]);
    end
    begin
      fall_wait_until(base + target - delay);
      fall_trigger(FALL_SINK, by_disable);
    end
  join
  for (int c = 0; c < 200 && fall_cycle < 0; c++) @(posedge clk);
  fall_armed = 1'b0;
  fall_restore(FALL_SINK, by_disable);
  wait_quiet(20000);
  model_set_uncertain(FALL_SINK, 0);
  port_ctl_h[FALL_SINK].report_lost = 1'b0;

  if (fall_cycle < 0) begin
    sb.error($sformatf("%s: port %0d never went down", what, FALL_SINK));
    return;
  end
  if (fall_words < 2 * words) hit[fall_words] = 1'b1;
  if (fall_words == 0 && !fall_on_word) hit[2 * words] = 1'b1;
  if (fall_on_end) hit[2 * words + 1] = 1'b1;

  // expected from the pins
  whole = 0;
  foreach (stream[i])
    if (find_received(port_ctl(FALL_SINK), stream[i], 1'b0) != null) whole++;
  lost = 2 - whole;
  void_only = fall_on_end && fall_words % words == words - 1 && !by_disable;
  $display("%s: down in cycle %0d, %0d cycles from the stream, %0d words before it%s, %0d packets whole",
           what, fall_cycle, fall_cycle - base, fall_words,
           fall_on_end ? ", end word on the pins" : (fall_on_word ? ", word on the pins" : ""),
           whole);
  if (fall_words / words > whole)
    sb.error($sformatf("%s: %0d packets fully received before the fall, %0d whole", what,
                       fall_words / words, whole));

  // the output VC carries whole packets again
  send(FALL_SRC, FALL_VC, new_packet(FALL_SINK, nbytes + 8));
  if (rival_vc >= 0) send(FALL_RIVAL, rival_vc, new_packet(FALL_LA, 21));
  expect_quiet(what);
  pipe_check_ends(what);
  pipe_log(1 << FALL_SINK, 1'b0);

  fall_read(out_vc, closing);
  if (closing.sent - opening.sent != whole + 1 + int'(rival_vc >= 0))
    sb.error($sformatf("%s: packets sent on <%0d,%0d> rose by %0d, expected %0d", what,
                       FALL_SINK, out_vc, closing.sent - opening.sent,
                       whole + 1 + int'(rival_vc >= 0)));
  if (closing.eeps != opening.eeps)
    sb.error($sformatf("%s: EEPs sent on <%0d,%0d> rose by %0d", what, FALL_SINK, out_vc,
                       closing.eeps - opening.eeps));
  if (closing.spills - opening.spills != lost - int'(void_only))
    sb.error($sformatf("%s: spill counter of <%0d,%0d> rose by %0d, expected %0d", what,
                       FALL_SRC, FALL_VC, closing.spills - opening.spills,
                       lost - int'(void_only)));

  // and against the model, which may not know a packet lost before any word
  loose = model_packet_count(PACKETS_LOOSE, FALL_SRC, FALL_VC);
  if (closing.sent != model_packet_count(PACKETS_TX, FALL_SINK, out_vc))
    sb.error($sformatf("%s: packets sent on <%0d,%0d> read %0d, model %0d", what, FALL_SINK,
                       out_vc, closing.sent, model_packet_count(PACKETS_TX, FALL_SINK, out_vc)));
  if (closing.spills < model_spill_count(FALL_SRC, FALL_VC) ||
      closing.spills > model_spill_count(FALL_SRC, FALL_VC) + loose)
    sb.error($sformatf("%s: spill counter of <%0d,%0d> reads %0d, model %0d to %0d", what,
                       FALL_SRC, FALL_VC, closing.spills, model_spill_count(FALL_SRC, FALL_VC),
                       model_spill_count(FALL_SRC, FALL_VC) + loose));
  if (closing.routing < model_route_error_count(FALL_SRC) ||
      closing.routing > model_route_error_count(FALL_SRC) + loose)
    sb.error($sformatf("%s: routing errors of port %0d read %0d, model %0d to %0d", what,
                       FALL_SRC, closing.routing, model_route_error_count(FALL_SRC),
                       model_route_error_count(FALL_SRC) + loose));
endtask

// One packet size and one way down, swept over the stream. Phases are the
// words received before the fall (0 to 2n-1), the fall before any word and,
// for a link, an end word on the pins as it falls.
task automatic fall_sweep(input bit by_disable, input int unsigned nbytes, input longint delay);
  bit hit[$];
  int words;
  longint base, first, last;
  string how;

  how = by_disable ? "disable" : "link";
  words = fall_words_of(nbytes);
  repeat (2 * words + 2) hit.push_back(1'b0);

  // the stream alone, for the cycles of its words on the pins
  fall_arm(FALL_SINK, model_out_vc(FALL_SRC, FALL_VC, FALL_SINK));
  @(negedge clk);
  base = longint'(tb_cycle) + 1;
  fall_wait_until(base);
  repeat (2) send(FALL_SRC, FALL_VC, new_packet(FALL_LA, nbytes));
  expect_quiet($sformatf("port_fall_sweep, %0d-word stream alone", words));
  fall_armed = 1'b0;
  first = fall_first_out - base;
  last = fall_last_out - base;
  $display("FALL stream of two %0d-word packets: words out in cycles %0d to %0d from the send",
           words, first, last);

  for (longint target = first - FALL_BEFORE; target <= last + FALL_AFTER; target++)
    fall_attempt(by_disable, nbytes, target, delay, hit,
                 $sformatf("port_fall_sweep, %s, %0d-word packets, down at cycle %0d", how,
                           words, target));

  for (int k = 0; k < 2 * words; k++)
    if (!hit[k])
      sb.error($sformatf("port_fall_sweep, %s, %0d-word packets: no fall with %0d words received",
                         how, words, k));
  if (!hit[2 * words])
    sb.error($sformatf("port_fall_sweep, %s, %0d-word packets: no fall before the first word",
                       how, words));
  if (!by_disable && !hit[2 * words + 1])
    sb.error($sformatf("port_fall_sweep, link, %0d-word packets: no fall on an end word", words));
endtask

task automatic test_port_fall_sweep();
  longint link_delay, disable_delay;

  cfg_route(FALL_LA, 1 << FALL_SINK, MODE_SINGLE, 0);
  cfg_commit();
  port_ctl_h[FALL_SRC].pace = 1'b0;
  port_ctl_h[FALL_RIVAL].pace = 1'b0;
  port_ctl_h[FALL_SINK].loosen_on_down = 1'b1;

  fall_delay(FALL_SINK, 1'b0, link_delay);
  fall_delay(FALL_SINK, 1'b1, disable_delay);
  $display("FALL port %0d down %0d cycles after its link request and %0d after the commit",
           FALL_SINK, link_delay, disable_delay);

  fall_sweep(1'b0, 5, link_delay);
  fall_sweep(1'b0, 28, link_delay);
  fall_sweep(1'b1, 5, disable_delay);
  fall_sweep(1'b1, 28, disable_delay);

  port_ctl_h[FALL_SINK].loosen_on_down = 1'b0;
  set_pacing(1'b1);
  fault_counters("port_fall_sweep");
endtask

// ============================================================================
// abort_at_end
// ============================================================================
// <1,3> sends packet A and then packet B back to back, and B passes straight
// onto the output VC of port 5 that A used. An abort is swept across the
// cycle in which A's end leaves: the source timer of <1,3> as A's end word
// comes in after a pause, the sink timer of A's other branch on port 7 as
// that branch's last credit comes back, or the link of port 7 as A's end word
// is sent there. Whatever happens to A, B must arrive whole and behind A.
function automatic void abort_check_next(input string what, input int out_vc,
                                         input grm_packet next);
  grm_port_ctl ctl;
  grm_packet delivered[$];
  ctl = port_ctl(ABORT_SINK);
  foreach (ctl.rx_log[k])
    if (ctl.rx_log[k].vc == out_vc) delivered.push_back(ctl.rx_log[k]);
  if (delivered.size() != 2)
    sb.error($sformatf("%s: %0d deliveries on <%0d,%0d>, expected 2", what, delivered.size(),
                       ABORT_SINK, out_vc));
  else if (delivered[1].end_marker != CTRL_EOP || delivered[1].bytes != next.bytes)
    sb.error($sformatf("%s: the second delivery on <%0d,%0d> is not the next packet whole",
                       what, ABORT_SINK, out_vc));
endfunction

// Source abort: A stops before its end word for a swept pause
task automatic abort_source(output int whole, output int cut);
  int out_vc;

  tmo_set(ABORT_SRC, ABORT_LIMIT, 0);
  cfg_commit();
  out_vc = model_out_vc(ABORT_SRC, ABORT_VC, ABORT_SINK);
  whole = 0;
  cut = 0;
  for (int pause = ABORT_LIMIT - 8; pause <= ABORT_LIMIT + 12; pause++) begin
    grm_packet first, next;
    int cuts;
    string what;

    what = $sformatf("abort_at_end, source pause of %0d cycles before the end word", pause);
    cuts = model_cut_count();
    pipe_log(1 << ABORT_SINK, 1'b1);
    first = new_packet(ABORT_LA_ONE, 60);
    next = new_packet(ABORT_LA_ONE, 30);
    send(ABORT_SRC, ABORT_VC, tmo_piece(first, 0, first.words.size() - 1));
    tmo_wait_sent(ABORT_SRC);
    repeat (pause) @(posedge clk);
    send(ABORT_SRC, ABORT_VC, tmo_piece(first, first.words.size() - 1, 1));
    send(ABORT_SRC, ABORT_VC, next);
    expect_quiet(what);
    pipe_check_ends(what);
    abort_check_next(what, out_vc, next);
    cuts = model_cut_count() - cuts;
    if (cuts > 1) sb.error($sformatf("%s: %0d branches cut, expected at most one", what, cuts));
    if (cuts == 0) whole++;
    else cut++;
    pipe_log(1 << ABORT_SINK, 1'b0);
  end
  tmo_set(ABORT_SRC, 0, 0);
  cfg_commit();
  tmo_check_spills("abort_at_end, source aborts");
endtask

// Sink close of A's other branch: its codec keeps one credit short of A, and
// the last credit comes back at a swept offset from the sink limit
task automatic abort_sink(output int whole, output int cut);
  grm_port_ctl other_ctl;
  int out_vc, other_vc;

  other_ctl = port_ctl(ABORT_OTHER);
  tmo_set(ABORT_OTHER, 0, ABORT_LIMIT);
  cfg_commit();
  out_vc = model_out_vc(ABORT_SRC, ABORT_VC, ABORT_SINK);
  other_vc = model_out_vc(ABORT_SRC, ABORT_VC, ABORT_OTHER);
  whole = 0;
  cut = 0;
  for (int offset = -12; offset <= 8; offset++) begin
    grm_packet first, next;
    int cuts, eeps, held;
    longint words, stall_start;
    string what;

    what = $sformatf("abort_at_end, last credit of the other branch %0d cycles past the limit",
                     offset);
    first = new_packet(ABORT_LA_FORK, 40);
    next = new_packet(ABORT_LA_ONE, 30);
    held = first.words.size() - 1;
    tmo_clog(ABORT_OTHER, held);
    pipe_log(1 << ABORT_SINK, 1'b1);
    cuts = model_cut_count();
    eeps = tmo_eeps[ABORT_OTHER][other_vc];
    words = other_ctl.words_on_vc[other_vc];

    send(ABORT_SRC, ABORT_VC, first);
    send(ABORT_SRC, ABORT_VC, next);
    for (int c = 0; c < 2000 && other_ctl.words_on_vc[other_vc] - words < held; c++)
      @(posedge clk);
    stall_start = longint'(tb_cycle);
    while (longint'(tb_cycle) < stall_start + ABORT_LIMIT + offset) @(posedge clk);
    other_ctl.depth[other_vc] = other_ctl.depth[other_vc] + 1;
    repeat (24) @(posedge clk);
    tmo_unclog(ABORT_OTHER);
    expect_quiet(what);
    pipe_check_ends(what);
    abort_check_next(what, out_vc, next);

    cuts = model_cut_count() - cuts;
    eeps = tmo_eeps[ABORT_OTHER][other_vc] - eeps;
    if (cuts > 1) sb.error($sformatf("%s: %0d branches cut, expected at most one", what, cuts));
    if (eeps != cuts)
      sb.error($sformatf("%s: %0d EEPs on <%0d,%0d> for %0d cut branches", what, eeps,
                         ABORT_OTHER, other_vc, cuts));
    if (cuts == 0) whole++;
    else cut++;
    pipe_log(1 << ABORT_SINK, 1'b0);
  end
  codec_restart(ABORT_OTHER, 32);
  tmo_set(ABORT_OTHER, 0, 0);
  cfg_commit();
  tmo_check_spills("abort_at_end, sink closes");
endtask

// Link loss of A's other port, swept around A's end word on its pins
task automatic abort_down(output int on_end, output int early, output int late);
  longint delay, base, last;
  int out_vc, other_vc;
  grm_packet first;

  out_vc = model_out_vc(ABORT_SRC, ABORT_VC, ABORT_SINK);
  other_vc = model_out_vc(ABORT_SRC, ABORT_VC, ABORT_OTHER);
  port_ctl_h[ABORT_OTHER].loosen_on_down = 1'b1;
  fall_delay(ABORT_OTHER, 1'b0, delay);

  // the pair alone, for the cycle of A's end word on the other port
  first = new_packet(ABORT_LA_FORK, 40);
  fall_arm(ABORT_OTHER, other_vc);
  @(negedge clk);
  base = longint'(tb_cycle);
  send(ABORT_SRC, ABORT_VC, first);
  send(ABORT_SRC, ABORT_VC, new_packet(ABORT_LA_ONE, 30));
  expect_quiet("abort_at_end, pair alone");
  fall_armed = 1'b0;
  last = fall_last_out - base;

  on_end = 0;
  early = 0;
  late = 0;
  for (longint target = last - 4; target <= last + 3; target++) begin
    grm_packet next;
    string what;

    what = $sformatf("abort_at_end, link of port %0d down at cycle %0d, end word at %0d",
                     ABORT_OTHER, target, last);
    pipe_log(1 << ABORT_SINK, 1'b1);
    first = new_packet(ABORT_LA_FORK, 40);
    next = new_packet(ABORT_LA_ONE, 30);
    model_set_uncertain(ABORT_OTHER, 1);
    port_ctl_h[ABORT_OTHER].report_lost = 1'b1;
    fall_arm(ABORT_OTHER, other_vc);
    @(negedge clk);
    base = longint'(tb_cycle);
    send(ABORT_SRC, ABORT_VC, first);
    send(ABORT_SRC, ABORT_VC, next);
    fall_wait_until(base + target - delay);
    fall_trigger(ABORT_OTHER, 1'b0);
    for (int c = 0; c < 200 && fall_cycle < 0; c++) @(posedge clk);
    fall_armed = 1'b0;
    fall_restore(ABORT_OTHER, 1'b0);
    wait_quiet(20000);
    model_set_uncertain(ABORT_OTHER, 0);
    port_ctl_h[ABORT_OTHER].report_lost = 1'b0;
    expect_quiet(what);
    pipe_check_ends(what);
    abort_check_next(what, out_vc, next);
    pipe_log(1 << ABORT_SINK, 1'b0);

    if (fall_on_end) on_end++;
    else if (fall_words < first.words.size()) early++;
    else late++;
  end
  port_ctl_h[ABORT_OTHER].loosen_on_down = 1'b0;
endtask

task automatic test_abort_at_end();
  int whole, cut, on_end, early, late;

  cfg_route(ABORT_LA_ONE, 1 << ABORT_SINK, MODE_SINGLE, 0);
  cfg_route(ABORT_LA_FORK, (1 << ABORT_SINK) | (1 << ABORT_OTHER), MODE_MCAST, 0);
  cfg_commit();
  port_ctl_h[ABORT_SRC].pace = 1'b0;

  abort_source(whole, cut);
  $display("ABORT AT END source: %0d rounds whole, %0d cut", whole, cut);
  if (whole == 0 || cut == 0)
    sb.error($sformatf("abort_at_end, source: %0d rounds whole and %0d cut, expected both",
                       whole, cut));

  abort_sink(whole, cut);
  $display("ABORT AT END sink: %0d rounds whole, %0d cut", whole, cut);
  if (whole == 0 || cut == 0)
    sb.error($sformatf("abort_at_end, sink: %0d rounds whole and %0d cut, expected both", whole,
                       cut));

  abort_down(on_end, early, late);
  $display("ABORT AT END link: %0d falls before the end word, %0d on it, %0d after it", early,
           on_end, late);
  if (on_end == 0 || early == 0 || late == 0)
    sb.error($sformatf("abort_at_end, link: %0d falls before the end word, %0d on it and %0d after it, expected each",
                       early, on_end, late));

  port_ctl_h[ABORT_SRC].pace = 1'b1;
  fault_counters("abort_at_end");
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_fall_test(input string name, output bit handled);
  handled = 1'b1;
  case (name)
    "port_fall_sweep": test_port_fall_sweep();
    "abort_at_end":    test_abort_at_end();
    default:           handled = 1'b0;
  endcase
endtask
