// ============================================================================
// test_second_abort.svh : owed second word closed as its owner aborts
// ============================================================================

// Included in grm_tb_top, after test_closed.svh, whose pin monitor and word
// checks it shares.

localparam int SECOND_SHORT = 1;
localparam int SECOND_SRC   = 2;
localparam int SECOND_FREE  = 4;
localparam int SECOND_SINK  = 8;

localparam int SECOND_LA_MCAST = 101;

localparam int unsigned SECOND_SRC_LIMIT  = 40;
localparam int unsigned SECOND_MCAST      = 47;
localparam int unsigned SECOND_PAUSE      = 400;
localparam int unsigned SECOND_FIRST_SINK = 46;
localparam int unsigned SECOND_LAST_SINK  = 56;

// The source run starts as the multicast head leaves port 4 and the sink run
// as the short tail's first word leaves port 8, each within a few cycles, so
// the close and the abort meet near the sink limit of the gap between the two
// on the pins plus the source limit. The sweep must reach this far past it on
// either side.
localparam int unsigned SECOND_SPARE = 5;

// ============================================================================
// Helpers
// ============================================================================
// First output word of a deleted tail past byte 0, bytes 1 to 8 of the packet
function automatic word_t second_short_word(input grm_packet short_pkt);
  word_t word;
  word = '0;
  for (int k = 0; k < BYTES_W; k++) word.data[8*k+:8] = short_pkt.bytes[k+1];
  return word;
endfunction

function automatic longint second_later(input longint a, input longint b);
  return a > b ? a : b;
endfunction

// Pins up to the credit return. The short tail must leave its first output
// word with the one credit of <8,w> and owe the second, the multicast head
// must leave port 4 after it and the abort's EEP follow within the release
// bound, and port 8 must neither send nor get a credit on <8,w> before the
// return. Returns 0 when the case was not reached.
function automatic bit second_check_stage(input string what, input int vc, input int out_sink,
                                          input int out_free, input longint release_at);
  longint first_out, head_in, head_free, eep_free;

  if (close_tx_at[SECOND_SINK][out_sink].size() == 0 ||
      close_rx_at[SECOND_SRC][vc].size() == 0 ||
      close_tx_at[SECOND_FREE][out_free].size() < 2) begin
    sb.error($sformatf("%s: %0d words out on <%0d,%0d>, %0d in on <%0d,%0d>, %0d out on <%0d,%0d>",
                       what, close_tx_at[SECOND_SINK][out_sink].size(), SECOND_SINK, out_sink,
                       close_rx_at[SECOND_SRC][vc].size(), SECOND_SRC, vc,
                       close_tx_at[SECOND_FREE][out_free].size(), SECOND_FREE, out_free));
    return 1'b0;
  end
  first_out = close_tx_at[SECOND_SINK][out_sink][0];
  head_in = close_rx_at[SECOND_SRC][vc][0];
  head_free = close_tx_at[SECOND_FREE][out_free][0];
  eep_free = close_tx_at[SECOND_FREE][out_free][1];

  if (close_tx_held[SECOND_SINK][out_sink][0] != 1) begin
    sb.error($sformatf("%s: switch held %0d credits on <%0d,%0d> for the short tail's first word, expected 1",
                       what, close_tx_held[SECOND_SINK][out_sink][0], SECOND_SINK, out_sink));
    return 1'b0;
  end
  if (close_count_before(close_tx_at[SECOND_SINK][out_sink], release_at) != 1 ||
      close_count_before(close_credit_at[SECOND_SINK][out_sink], release_at) != 0) begin
    sb.error($sformatf("%s: %0d words out and %0d credits given on <%0d,%0d> before the return in cycle %0d",
                       what, close_count_before(close_tx_at[SECOND_SINK][out_sink], release_at),
                       close_count_before(close_credit_at[SECOND_SINK][out_sink], release_at),
                       SECOND_SINK, out_sink, release_at));
    return 1'b0;
  end
  if (head_in <= first_out || head_free <= head_in) begin
    sb.error($sformatf("%s: multicast head in at cycle %0d and out on port 4 at %0d, short tail's first word out at %0d",
                       what, head_in, head_free, first_out));
    return 1'b0;
  end
  if (!close_is_eep(close_tx_word[SECOND_FREE][out_free][1])) begin
    sb.error($sformatf("%s: word 2 on <%0d,%0d> is %h, not the abort's EEP", what, SECOND_FREE,
                       out_free, close_tx_word[SECOND_FREE][out_free][1]));
    return 1'b0;
  end
  tmo_check_release($sformatf("%s: abort", what),
                    eep_free - head_free - longint'(SECOND_SRC_LIMIT));
  return 1'b1;
endfunction

// ============================================================================
// second_close_abort
// ============================================================================
// One phase from idle. Port 8 holds one credit on <8,w>, and the short packet
// of <1,w> to path address 8 leaves the first word of its tail with it. The
// multicast of <2,w> is sent as that word leaves and stops after its head,
// so its source run starts as its head leaves port 4. Credits of port 8 come
// back give_back cycles past the later of the abort's EEP on port 4 and the
// bound by which the sink close has come, which is some 15 cycles past the
// close when both land together.
task automatic second_phase(input int unsigned sink_limit, input int vc,
                            input int unsigned give_back, output int eeps_seen,
                            output int near);
  grm_port_ctl sink_ctl, free_ctl;
  grm_packet short_pkt, mcast;
  int out_sink, out_free, cuts, eeps_sink, eeps_free, spills_short, spills_src;
  int tx_model, eep_model, bare;
  logic [31:0] tx_before, eep_before, tx_after, eep_after, spill_value;
  longint first_out, head_in, head_free, eep_free, close_by, release_at;
  word_t want[$];
  string what;

  what = $sformatf("second_close_abort, sink limit %0d, VC %0d", sink_limit, vc);
  eeps_seen = -1;
  near = -1;
  sink_ctl = port_ctl(SECOND_SINK);
  free_ctl = port_ctl(SECOND_FREE);
  out_sink = model_out_vc(SECOND_SHORT, vc, SECOND_SINK);
  out_free = model_out_vc(SECOND_SRC, vc, SECOND_FREE);
  if (model_out_vc(SECOND_SRC, vc, SECOND_SINK) != out_sink) begin
    sb.error($sformatf("%s: <%0d,%0d> and <%0d,%0d> take different VCs of port %0d", what,
                       SECOND_SHORT, vc, SECOND_SRC, vc, SECOND_SINK));
    return;
  end

  // sink limit, one credit on every VC of port 8
  tmo_set(SECOND_SINK, 0, sink_limit);
  cfg_commit();
  tmo_clog(SECOND_SINK, 1);
  sink_ctl.rx_log.delete();
  sink_ctl.log_rx = 1'b1;
  free_ctl.rx_log.delete();
  free_ctl.log_rx = 1'b1;

  // baselines
  cuts = model_cut_count();
  eeps_sink = tmo_eeps[SECOND_SINK][out_sink];
  eeps_free = tmo_eeps[SECOND_FREE][out_free];
  spills_short = model_spill_count(SECOND_SHORT, vc);
  spills_src = model_spill_count(SECOND_SRC, vc);
  tx_model = model_packet_count(PACKETS_TX, SECOND_SINK, out_sink);
  eep_model = model_packet_count(PACKETS_TX_EEP, SECOND_SINK, out_sink);
  tmo_read_counter(STAT_TX + 8 * SECOND_SINK + out_sink, tx_before);
  tmo_read_counter(STAT_TX + 80 + 8 * SECOND_SINK + out_sink, eep_before);

  // short packet, then the multicast head as its first tail word leaves
  close_arm();
  @(negedge clk);
  short_pkt = new_packet(SECOND_SINK, 9 + $urandom_range(6));
  mcast = new_packet(SECOND_LA_MCAST, SECOND_MCAST);
  send(SECOND_SHORT, vc, short_pkt);
  close_wait_words(SECOND_SINK, out_sink, 1'b1, 1, 200);
  if (close_tx_at[SECOND_SINK][out_sink].size() == 0) begin
    sb.error($sformatf("%s: no word of the short packet out", what));
    close_armed = 1'b0;
    return;
  end
  send(SECOND_SRC, vc, tmo_piece(mcast, 0, 1));
  first_out = close_tx_at[SECOND_SINK][out_sink][0];

  // abort on port 4, then the credits of port 8
  close_wait_words(SECOND_FREE, out_free, 1'b1, 2, 400);
  if (close_tx_at[SECOND_FREE][out_free].size() < 2) begin
    sb.error($sformatf("%s: %0d words out on <%0d,%0d> and no abort", what,
                       close_tx_at[SECOND_FREE][out_free].size(), SECOND_FREE, out_free));
    close_armed = 1'b0;
    codec_restart(SECOND_SINK, 32);
    return;
  end
  head_in = close_rx_at[SECOND_SRC][vc][0];
  head_free = close_tx_at[SECOND_FREE][out_free][0];
  eep_free = close_tx_at[SECOND_FREE][out_free][1];
  close_by = first_out + longint'(sink_limit) + longint'(TMO_BOUND);
  release_at = second_later(close_by, eep_free) + longint'(give_back);
  while (longint'(tb_cycle) < release_at) @(negedge clk);
  sink_ctl.depth[out_sink] = 32;
  sink_ctl.drain_pct = 100;

  // rest of the multicast, which is spilled
  while (longint'(tb_cycle) < head_in + longint'(SECOND_PAUSE)) @(negedge clk);
  send(SECOND_SRC, vc, tmo_piece(mcast, 1, mcast.words.size() - 1));
  expect_quiet(what, 4000);
  close_armed = 1'b0;
  sink_ctl.log_rx = 1'b0;
  free_ctl.log_rx = 1'b0;
  eeps_seen = tmo_eeps[SECOND_SINK][out_sink] - eeps_sink;
  near = int'(head_free - first_out) + int'(SECOND_SRC_LIMIT);

  $display("SECOND %s: short tail's first word out %0d, multicast head in %0d, out on port 4 %0d, abort EEP on port 4 %0d, credits back %0d, close and abort meet near limit %0d, %0d EEPs on <%0d,%0d>",
           what, first_out, head_in, head_free, eep_free, release_at, near, eeps_seen,
           SECOND_SINK, out_sink);
  if (near < int'(SECOND_FIRST_SINK + SECOND_SPARE) || near + int'(SECOND_SPARE) > int'(SECOND_LAST_SINK))
    sb.error($sformatf("%s: close and abort meet near sink limit %0d, less than %0d inside the sweep of %0d to %0d",
                       what, near, SECOND_SPARE, SECOND_FIRST_SINK, SECOND_LAST_SINK));

  if (!second_check_stage(what, vc, out_sink, out_free, release_at)) begin
    codec_restart(SECOND_SINK, 32);
    return;
  end

  // port 8: the short tail's first word, its EEP, then the multicast's EEP
  want.delete();
  want.push_back(second_short_word(short_pkt));
  want.push_back(close_eep_word());
  want.push_back(close_eep_word());
  close_check_words(what, SECOND_SINK, out_sink, want);

  // port 4: the multicast head and the abort's EEP
  want.delete();
  want.push_back(mcast.words[0]);
  want.push_back(close_eep_word());
  close_check_words(what, SECOND_FREE, out_free, want);

  // deliveries, the short packet cut before its second word and an EEP alone
  pipe_check_cut(what, SECOND_SINK, out_sink, short_pkt, 1'b1, 2);
  pipe_check_cut(what, SECOND_FREE, out_free, mcast, 1'b0, 1);
  bare = 0;
  foreach (sink_ctl.rx_log[i])
    if (sink_ctl.rx_log[i].vc == out_sink && sink_ctl.rx_log[i].bytes.size() == 0 &&
        sink_ctl.rx_log[i].end_marker == CTRL_EEP)
      bare++;
  if (bare != 1)
    sb.error($sformatf("%s: %0d EEPs alone on <%0d,%0d>, expected 1 for the multicast", what,
                       bare, SECOND_SINK, out_sink));
  pipe_check_eep_count(what, SECOND_SINK, out_sink, eeps_sink, 2);
  pipe_check_eep_count(what, SECOND_FREE, out_free, eeps_free, 1);
  tmo_check_cuts(what, cuts, 3);

  // spills of both input VCs against the model and the case
  if (model_spill_count(SECOND_SHORT, vc) - spills_short != 1 ||
      model_spill_count(SECOND_SRC, vc) - spills_src != 1)
    sb.error($sformatf("%s: model counts %0d spilled packets on <%0d,%0d> and %0d on <%0d,%0d>, expected 1 and 1",
                       what, model_spill_count(SECOND_SHORT, vc) - spills_short, SECOND_SHORT,
                       vc, model_spill_count(SECOND_SRC, vc) - spills_src, SECOND_SRC, vc));
  tmo_read_counter(STAT_SPILL + 8 * SECOND_SHORT + vc, spill_value);
  if (spill_value != 32'(model_spill_count(SECOND_SHORT, vc)))
    sb.error($sformatf("%s: spill counter of <%0d,%0d> reads %0d, model %0d", what, SECOND_SHORT,
                       vc, spill_value, model_spill_count(SECOND_SHORT, vc)));
  tmo_read_counter(STAT_SPILL + 8 * SECOND_SRC + vc, spill_value);
  if (spill_value != 32'(model_spill_count(SECOND_SRC, vc)))
    sb.error($sformatf("%s: spill counter of <%0d,%0d> reads %0d, model %0d", what, SECOND_SRC,
                       vc, spill_value, model_spill_count(SECOND_SRC, vc)));

  // transmit counters of <8,w>, two packets both ending with EEP
  tmo_read_counter(STAT_TX + 8 * SECOND_SINK + out_sink, tx_after);
  tmo_read_counter(STAT_TX + 80 + 8 * SECOND_SINK + out_sink, eep_after);
  tx_model = model_packet_count(PACKETS_TX, SECOND_SINK, out_sink) - tx_model;
  eep_model = model_packet_count(PACKETS_TX_EEP, SECOND_SINK, out_sink) - eep_model;
  if (tx_after - tx_before != 32'(tx_model) || eep_after - eep_before != 32'(eep_model))
    sb.error($sformatf("%s: <%0d,%0d> counted %0d packets sent and %0d with EEP, model %0d and %0d",
                       what, SECOND_SINK, out_sink, tx_after - tx_before, eep_after - eep_before,
                       tx_model, eep_model));
  if (tx_model != 2 || eep_model != 2)
    sb.error($sformatf("%s: model counts %0d packets sent on <%0d,%0d> and %0d with EEP, expected 2 and 2",
                       what, tx_model, SECOND_SINK, out_sink, eep_model));

  codec_restart(SECOND_SINK, 32);
endtask

// The limits run past both sides of the one whose sink close lands in the
// cycle of the abort, so a few cycles of drift still leave it inside. That
// limit is taken from the pins, and the phases with an EEP missing are named
// apart.
task automatic test_second_close_abort();
  int vcs[3] = '{6, 1, 3};
  grm_port_ctl short_ctl, src_ctl;
  int eeps_seen, near, phase;
  string short_of, met_at;

  // every phase is reported, so the run goes on past a failed one
  if (sb.max_errors < 100) sb.max_errors = 100;
  short_ctl = port_ctl(SECOND_SHORT);
  src_ctl = port_ctl(SECOND_SRC);
  short_ctl.pace = 1'b0;
  src_ctl.pace = 1'b0;
  cfg_route(SECOND_LA_MCAST, (1 << SECOND_FREE) | (1 << SECOND_SINK), MODE_MCAST, 0);
  tmo_set(SECOND_SRC, SECOND_SRC_LIMIT, 0);
  cfg_commit();

  phase = 0;
  short_of = "";
  met_at = "";
  foreach (vcs[j])
    for (int unsigned limit = SECOND_FIRST_SINK; limit <= SECOND_LAST_SINK; limit++) begin
      second_phase(limit, vcs[j], 5 + phase % 11, eeps_seen, near);
      if (near == int'(limit)) met_at = {met_at, $sformatf(" %0d on VC %0d", limit, vcs[j])};
      if (eeps_seen >= 0 && eeps_seen < 2)
        short_of = {short_of, $sformatf(" %0d on VC %0d (%0d EEP)", limit, vcs[j], eeps_seen)};
      phase++;
    end
  $display("SECOND: close and abort in one cycle by the pins at sink limit%s",
           met_at == "" ? " none" : met_at);
  if (short_of == "")
    $display("SECOND: two EEPs on port 8 in every one of %0d phases", phase);
  else
    $display("SECOND: EEP missing at sink limit%s", short_of);

  tmo_set(SECOND_SRC, 0, 0);
  tmo_set(SECOND_SINK, 0, 0);
  cfg_commit();
  tmo_check_spills("second_close_abort");
  fault_counters("second_close_abort");
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_second_test(input string name, output bit handled);
  handled = 1'b1;
  case (name)
    "second_close_abort": test_second_close_abort();
    default:              handled = 1'b0;
  endcase
endtask
