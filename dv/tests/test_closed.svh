// ============================================================================
// test_closed.svh : sink-stall expiry on a branch already aborted
// ============================================================================

// Included in grm_tb_top.

// <2,w> sends a 26-word multicast to ports 4 and 8 and pauses after word 21.
// Port 8 holds 20 credits, so its branch waits for word 21 as port 4 takes
// it, and the source and sink runs start together. The source limit of 40
// expires first and closes both branches, and the sink limit of 42 or 43
// expires one or two cycles later on a branch that has already ended. The
// packet of <5,w> waiting for <8,w> must follow the one EEP whole.
localparam int CLOSE_SRC      = 2;
localparam int CLOSE_RIVAL    = 5;
localparam int CLOSE_FREE     = 4;
localparam int CLOSE_BLOCK    = 7;
localparam int CLOSE_SINK     = 8;

localparam int CLOSE_LA_MCAST = 101;
localparam int CLOSE_LA_BLOCK = 107;
localparam int CLOSE_LA_SINK  = 108;

localparam int unsigned CLOSE_SRC_LIMIT = 40;
localparam int unsigned CLOSE_BYTES     = 207;
localparam int unsigned CLOSE_FIRST     = 21;
localparam int unsigned CLOSE_CREDITS   = 20;
localparam int unsigned CLOSE_PAUSE     = 400;
localparam int unsigned CLOSE_LAG       = 4;

// Port 7 gets its credits back this long after port 8 in the phases where
// the rival packet queues behind a packet to port 7
localparam int unsigned CLOSE_BLOCK_HOLD = 60;

// ============================================================================
// Pin monitor
// ============================================================================
// Cycles are those of the edge that samples the pin. The credits the switch
// holds on <p,v> are the pulses on tx_credit less the words on the transmit
// pins since the port came up.
bit     close_armed = 1'b0;
int     close_credits   [NUM_PORTS][NUM_VCS];
longint close_rx_at     [NUM_PORTS][NUM_VCS][$];
longint close_tx_at     [NUM_PORTS][NUM_VCS][$];
word_t  close_tx_word   [NUM_PORTS][NUM_VCS][$];
int     close_tx_held   [NUM_PORTS][NUM_VCS][$];
longint close_credit_at [NUM_PORTS][NUM_VCS][$];

always @(posedge clk) begin
  for (int p = 1; p < NUM_PORTS; p++) begin
    if (link_up[p] !== 1'b1 || port_ready[p] !== 1'b1) begin
      for (int v = 0; v < NUM_VCS; v++) close_credits[p][v] = 0;
    end else begin
      if (tx_valid[p] === 1'b1) begin
        int v;
        v = int'(tx_vc[p]);
        if (close_armed) begin
          close_tx_at[p][v].push_back(longint'(tb_cycle));
          close_tx_word[p][v].push_back({tx_flag[p], tx_data[p]});
          close_tx_held[p][v].push_back(close_credits[p][v]);
        end
        close_credits[p][v]--;
      end
      for (int v = 0; v < NUM_VCS; v++)
        if (tx_credit[p][v] === 1'b1) begin
          close_credits[p][v]++;
          if (close_armed) close_credit_at[p][v].push_back(longint'(tb_cycle));
        end
      if (close_armed && rx_valid[p] === 1'b1)
        close_rx_at[p][int'(rx_vc[p])].push_back(longint'(tb_cycle));
    end
  end
end

function automatic void close_arm();
  for (int p = 0; p < NUM_PORTS; p++)
    for (int v = 0; v < NUM_VCS; v++) begin
      close_rx_at[p][v].delete();
      close_tx_at[p][v].delete();
      close_tx_word[p][v].delete();
      close_tx_held[p][v].delete();
      close_credit_at[p][v].delete();
    end
  close_armed = 1'b1;
endfunction

// ============================================================================
// Helpers
// ============================================================================
function automatic word_t close_eep_word();
  word_t word;
  word = '0;
  word.flag = '1;
  word.data[7:0] = CTRL_EEP;
  return word;
endfunction

function automatic bit close_is_eep(input word_t word);
  return word.flag[0] && word.data[7:0] == CTRL_EEP;
endfunction

function automatic int close_count_before(input longint at[$], input longint cycle);
  int n;
  n = 0;
  foreach (at[i]) if (at[i] < cycle) n++;
  return n;
endfunction

task automatic close_wait_words(input int port, input int vc, input bit transmit,
                                input int count, input int unsigned timeout);
  for (int unsigned c = 0; c < timeout; c++) begin
    if ((transmit ? close_tx_at[port][vc].size() : close_rx_at[port][vc].size()) >= count)
      return;
    @(negedge clk);
  end
endtask

// Words on the transmit pins of <port,vc> against the words wanted, with the
// first difference named. An EEP word where another word is due is an end
// that no packet of the case owes.
function automatic void close_check_words(input string what, input int port, input int vc,
                                          input word_t want[$]);
  word_t got[$];
  got = close_tx_word[port][vc];
  for (int k = 0; k < want.size() && k < got.size(); k++)
    if (got[k] !== want[k]) begin
      if (close_is_eep(got[k]) && !close_is_eep(want[k]))
        sb.error($sformatf("%s: word %0d on <%0d,%0d> is an extra EEP (%h), expected %h",
                           what, k + 1, port, vc, got[k], want[k]));
      else
        sb.error($sformatf("%s: word %0d on <%0d,%0d> is %h, expected %h", what, k + 1, port,
                           vc, got[k], want[k]));
      return;
    end
  if (got.size() != want.size())
    sb.error($sformatf("%s: %0d words on <%0d,%0d>, expected %0d%s", what, got.size(), port, vc,
                       want.size(),
                       got.size() > want.size() && close_is_eep(got[want.size()]) ?
                       ", the first extra one an EEP" : ""));
endfunction

// Receive and transmit cycles up to the abort. Port 8 must have spent its 20
// credits on words 1 to 20 and got none back before the release, and port 4
// must have taken word 21 as promptly as word 20, so that the source run and
// the sink run of <8,w> start together. The abort must come within the
// release bound of the source limit, and the rival must be waiting by then.
// Returns 0 when the case was not reached.
function automatic bit close_check_stage(input string what, input int vc, input int out_sink,
                                         input int out_free, input int rival_words,
                                         input longint release_at, output longint eep_free);
  longint in20, in21, free20, free21, sink20, credit_at, over;
  int lag20, lag21;

  eep_free = -1;
  if (close_rx_at[CLOSE_SRC][vc].size() < CLOSE_FIRST ||
      close_tx_at[CLOSE_SINK][out_sink].size() < CLOSE_CREDITS ||
      close_tx_at[CLOSE_FREE][out_free].size() < CLOSE_FIRST + 1) begin
    sb.error($sformatf("%s: %0d words in on <%0d,%0d>, %0d out on <%0d,%0d>, %0d out on <%0d,%0d>",
                       what, close_rx_at[CLOSE_SRC][vc].size(), CLOSE_SRC, vc,
                       close_tx_at[CLOSE_SINK][out_sink].size(), CLOSE_SINK, out_sink,
                       close_tx_at[CLOSE_FREE][out_free].size(), CLOSE_FREE, out_free));
    return 1'b0;
  end
  in20 = close_rx_at[CLOSE_SRC][vc][CLOSE_FIRST-2];
  in21 = close_rx_at[CLOSE_SRC][vc][CLOSE_FIRST-1];
  free20 = close_tx_at[CLOSE_FREE][out_free][CLOSE_FIRST-2];
  free21 = close_tx_at[CLOSE_FREE][out_free][CLOSE_FIRST-1];
  sink20 = close_tx_at[CLOSE_SINK][out_sink][CLOSE_CREDITS-1];
  eep_free = close_tx_at[CLOSE_FREE][out_free][CLOSE_FIRST];
  credit_at = close_credit_at[CLOSE_SINK][out_sink].size() != 0 ?
              close_credit_at[CLOSE_SINK][out_sink][0] : -1;
  lag20 = int'(free20 - in20);
  lag21 = int'(free21 - in21);
  $display("CLOSE %s: word 21 in %0d, word 20 out on port 8 %0d, word 21 out on port 4 %0d, abort EEP on port 4 %0d (%0d after word 20 on port 8), first credit back on port 8 %0d",
           what, in21, sink20, free21, eep_free, eep_free - sink20, credit_at);

  if (close_tx_held[CLOSE_SINK][out_sink][0] != int'(CLOSE_CREDITS)) begin
    sb.error($sformatf("%s: switch held %0d credits on <%0d,%0d> for word 1, expected %0d", what,
                       close_tx_held[CLOSE_SINK][out_sink][0], CLOSE_SINK, out_sink,
                       CLOSE_CREDITS));
    return 1'b0;
  end
  if (close_count_before(close_credit_at[CLOSE_SINK][out_sink], release_at) != 0 ||
      close_count_before(close_tx_at[CLOSE_SINK][out_sink], release_at) != int'(CLOSE_CREDITS)) begin
    sb.error($sformatf("%s: %0d credits given and %0d words out on <%0d,%0d> before the release in cycle %0d",
                       what, close_count_before(close_credit_at[CLOSE_SINK][out_sink], release_at),
                       close_count_before(close_tx_at[CLOSE_SINK][out_sink], release_at),
                       CLOSE_SINK, out_sink, release_at));
    return 1'b0;
  end
  if (sink20 > free21 || lag21 > lag20) begin
    sb.error($sformatf("%s: word 20 out on port 8 in %0d and word 21 out on port 4 in %0d, %0d and %0d cycles after their arrival, so the runs do not start together",
                       what, sink20, free21, lag20, lag21));
    return 1'b0;
  end
  if (!close_is_eep(close_tx_word[CLOSE_FREE][out_free][CLOSE_FIRST])) begin
    sb.error($sformatf("%s: word %0d on <%0d,%0d> is %h, not the abort's EEP", what,
                       CLOSE_FIRST + 1, CLOSE_FREE, out_free,
                       close_tx_word[CLOSE_FREE][out_free][CLOSE_FIRST]));
    return 1'b0;
  end
  over = eep_free - free21 - longint'(CLOSE_SRC_LIMIT);
  tmo_check_release($sformatf("%s: abort", what), over);
  if (close_count_before(close_rx_at[CLOSE_RIVAL][vc], free21) < rival_words) begin
    sb.error($sformatf("%s: %0d of %0d words of <%0d,%0d> in before word 21 left port 4", what,
                       close_count_before(close_rx_at[CLOSE_RIVAL][vc], free21), rival_words,
                       CLOSE_RIVAL, vc));
    return 1'b0;
  end
  return 1'b1;
endfunction

// ============================================================================
// sink_close_after_abort
// ============================================================================
// One phase from idle. Port 8 gets its credits back give_back cycles past the
// sink expiry, taken as the abort's EEP on port 4 plus the difference of the
// limits. With behind_block, <5,w> first sends a packet to port 7, which gets
// no credit until later, so that its packet to port 8 is granted <8,w> as its
// next connection.
task automatic close_phase(input int unsigned sink_limit, input int vc, input bit behind_block,
                           input int unsigned give_back);
  grm_port_ctl sink_ctl, free_ctl, block_ctl;
  grm_packet mcast, rival, block;
  int out_sink, out_free, out_block, rival_words;
  int cuts, eeps_sink, eeps_free, spills, tx_model, eep_model, deliveries;
  logic [31:0] tx_before, eep_before, tx_after, eep_after;
  longint head_in, resume_at, release_at, eep_free;
  word_t want[$];
  string what, where;

  where = behind_block ? "behind a packet to port 7" : "waiting for port 8";
  what = $sformatf("sink_close_after_abort, sink limit %0d, VC %0d, %s", sink_limit, vc, where);
  sink_ctl = port_ctl(CLOSE_SINK);
  free_ctl = port_ctl(CLOSE_FREE);
  block_ctl = port_ctl(CLOSE_BLOCK);
  out_sink = model_out_vc(CLOSE_SRC, vc, CLOSE_SINK);
  out_free = model_out_vc(CLOSE_SRC, vc, CLOSE_FREE);
  out_block = model_out_vc(CLOSE_RIVAL, vc, CLOSE_BLOCK);
  if (model_out_vc(CLOSE_RIVAL, vc, CLOSE_SINK) != out_sink) begin
    sb.error($sformatf("%s: <%0d,%0d> and <%0d,%0d> take different VCs of port %0d", what,
                       CLOSE_SRC, vc, CLOSE_RIVAL, vc, CLOSE_SINK));
    return;
  end

  // sink limit, 20 credits on port 8, none on port 7
  tmo_set(CLOSE_SINK, 0, sink_limit);
  cfg_commit();
  tmo_clog(CLOSE_SINK, CLOSE_CREDITS);
  if (behind_block) tmo_clog(CLOSE_BLOCK, 0);
  sink_ctl.rx_log.delete();
  sink_ctl.log_rx = 1'b1;
  free_ctl.rx_log.delete();
  free_ctl.log_rx = 1'b1;

  // baselines
  cuts = model_cut_count();
  eeps_sink = tmo_eeps[CLOSE_SINK][out_sink];
  eeps_free = tmo_eeps[CLOSE_FREE][out_free];
  spills = model_spill_count(CLOSE_SRC, vc);
  tx_model = model_packet_count(PACKETS_TX, CLOSE_SINK, out_sink);
  eep_model = model_packet_count(PACKETS_TX_EEP, CLOSE_SINK, out_sink);
  tmo_read_counter(STAT_TX + 8 * CLOSE_SINK + out_sink, tx_before);
  tmo_read_counter(STAT_TX + 80 + 8 * CLOSE_SINK + out_sink, eep_before);

  // multicast up to word 21, the rival a few cycles behind its head
  close_arm();
  @(negedge clk);
  mcast = new_packet(CLOSE_LA_MCAST, CLOSE_BYTES);
  rival = new_packet(CLOSE_LA_SINK, 30 + $urandom_range(30));
  send(CLOSE_SRC, vc, tmo_piece(mcast, 0, CLOSE_FIRST));
  close_wait_words(CLOSE_SRC, vc, 1'b0, 1, 200);
  if (close_rx_at[CLOSE_SRC][vc].size() == 0) begin
    sb.error($sformatf("%s: multicast head never sent", what));
    close_armed = 1'b0;
    return;
  end
  head_in = close_rx_at[CLOSE_SRC][vc][0];
  while (longint'(tb_cycle) < head_in + CLOSE_LAG) @(negedge clk);
  rival_words = rival.words.size();
  if (behind_block) begin
    block = new_packet(CLOSE_LA_BLOCK, 40);
    send(CLOSE_RIVAL, vc, block);
    rival_words += block.words.size();
  end
  send(CLOSE_RIVAL, vc, rival);

  // port 8 credits back past the sink expiry
  close_wait_words(CLOSE_SRC, vc, 1'b0, CLOSE_FIRST, 500);
  close_wait_words(CLOSE_SINK, out_sink, 1'b1, CLOSE_CREDITS, 500);
  if (close_tx_at[CLOSE_SINK][out_sink].size() < CLOSE_CREDITS ||
      close_rx_at[CLOSE_SRC][vc].size() < CLOSE_FIRST) begin
    sb.error($sformatf("%s: %0d words in and %0d out on port 8 before the stall", what,
                       close_rx_at[CLOSE_SRC][vc].size(),
                       close_tx_at[CLOSE_SINK][out_sink].size()));
    close_armed = 1'b0;
    return;
  end
  resume_at = close_rx_at[CLOSE_SRC][vc][CLOSE_FIRST-1] + CLOSE_PAUSE;
  close_wait_words(CLOSE_FREE, out_free, 1'b1, CLOSE_FIRST + 1, 200);
  if (close_tx_at[CLOSE_FREE][out_free].size() <= CLOSE_FIRST) begin
    sb.error($sformatf("%s: %0d words out on <%0d,%0d> and no abort", what,
                       close_tx_at[CLOSE_FREE][out_free].size(), CLOSE_FREE, out_free));
    close_armed = 1'b0;
    return;
  end
  release_at = close_tx_at[CLOSE_FREE][out_free][CLOSE_FIRST] +
               longint'(sink_limit - CLOSE_SRC_LIMIT) + longint'(give_back);
  while (longint'(tb_cycle) < release_at) @(negedge clk);
  sink_ctl.depth[out_sink] = 32;
  sink_ctl.drain_pct = 100;

  // port 7 next, then the rest of the multicast, which is spilled
  if (behind_block) begin
    while (longint'(tb_cycle) < release_at + CLOSE_BLOCK_HOLD) @(negedge clk);
    block_ctl.depth[out_block] = 32;
    block_ctl.drain_pct = 100;
  end
  while (longint'(tb_cycle) < resume_at) @(negedge clk);
  send(CLOSE_SRC, vc, tmo_piece(mcast, CLOSE_FIRST, mcast.words.size() - CLOSE_FIRST));
  expect_quiet(what);
  close_armed = 1'b0;
  sink_ctl.log_rx = 1'b0;
  free_ctl.log_rx = 1'b0;

  if (!close_check_stage(what, vc, out_sink, out_free, rival_words, release_at, eep_free)) begin
    codec_restart(CLOSE_SINK, 32);
    if (behind_block) codec_restart(CLOSE_BLOCK, 32);
    return;
  end

  // port 4: words 1 to 21 and the abort's EEP
  want.delete();
  for (int k = 0; k < CLOSE_FIRST; k++) want.push_back(mcast.words[k]);
  want.push_back(close_eep_word());
  close_check_words(what, CLOSE_FREE, out_free, want);

  // port 8: words 1 to 20, one EEP and the rival whole
  want.delete();
  for (int k = 0; k < CLOSE_CREDITS; k++) want.push_back(mcast.words[k]);
  want.push_back(close_eep_word());
  foreach (rival.words[k]) want.push_back(rival.words[k]);
  close_check_words(what, CLOSE_SINK, out_sink, want);
  if (close_tx_word[CLOSE_SINK][out_sink].size() > CLOSE_CREDITS)
    $display("CLOSE %s: branch EEP on port 8 in cycle %0d, %0d after word 20 and %0d after the release",
             what, close_tx_at[CLOSE_SINK][out_sink][CLOSE_CREDITS],
             close_tx_at[CLOSE_SINK][out_sink][CLOSE_CREDITS] -
             close_tx_at[CLOSE_SINK][out_sink][CLOSE_CREDITS-1],
             close_tx_at[CLOSE_SINK][out_sink][CLOSE_CREDITS] - release_at);
  if (behind_block) begin
    want.delete();
    foreach (block.words[k]) want.push_back(block.words[k]);
    close_check_words(what, CLOSE_BLOCK, out_block, want);
  end

  // deliveries, one cut on each branch and the rival whole
  pipe_check_cut(what, CLOSE_FREE, out_free, mcast, 1'b0, CLOSE_FIRST);
  pipe_check_cut(what, CLOSE_SINK, out_sink, mcast, 1'b0, CLOSE_CREDITS);
  deliveries = 0;
  foreach (sink_ctl.rx_log[i]) begin
    if (sink_ctl.rx_log[i].vc != out_sink) continue;
    deliveries++;
    if (sink_ctl.rx_log[i].bytes.size() == 0)
      sb.error($sformatf("%s: empty packet ending with %s on <%0d,%0d> in cycle %0d", what,
                         sink_ctl.rx_log[i].end_marker == CTRL_EEP ? "EEP" : "EOP", CLOSE_SINK,
                         out_sink, sink_ctl.rx_log[i].last_cycle));
  end
  if (deliveries != 2)
    sb.error($sformatf("%s: %0d packets on <%0d,%0d>, expected the cut branch and the rival",
                       what, deliveries, CLOSE_SINK, out_sink));
  begin
    grm_packet got;
    got = find_received(sink_ctl, rival, 1'b0);
    if (got == null || got.end_marker != CTRL_EOP)
      sb.error($sformatf("%s: %0d-byte packet of <%0d,%0d> did not arrive whole", what,
                         rival.bytes.size(), CLOSE_RIVAL, vc));
  end
  pipe_check_eep_count(what, CLOSE_SINK, out_sink, eeps_sink, 1);
  pipe_check_eep_count(what, CLOSE_FREE, out_free, eeps_free, 1);
  tmo_check_cuts(what, cuts, 2);
  if (model_spill_count(CLOSE_SRC, vc) - spills != 1)
    sb.error($sformatf("%s: model counts %0d spilled packets on <%0d,%0d>, expected 1", what,
                       model_spill_count(CLOSE_SRC, vc) - spills, CLOSE_SRC, vc));

  // transmit counters of <8,w>, two packets of which one ends with EEP
  tmo_read_counter(STAT_TX + 8 * CLOSE_SINK + out_sink, tx_after);
  tmo_read_counter(STAT_TX + 80 + 8 * CLOSE_SINK + out_sink, eep_after);
  tx_model = model_packet_count(PACKETS_TX, CLOSE_SINK, out_sink) - tx_model;
  eep_model = model_packet_count(PACKETS_TX_EEP, CLOSE_SINK, out_sink) - eep_model;
  if (tx_after - tx_before != 32'(tx_model) || eep_after - eep_before != 32'(eep_model))
    sb.error($sformatf("%s: <%0d,%0d> counted %0d packets sent and %0d with EEP, model %0d and %0d",
                       what, CLOSE_SINK, out_sink, tx_after - tx_before, eep_after - eep_before,
                       tx_model, eep_model));
  if (tx_model != 2 || eep_model != 1)
    sb.error($sformatf("%s: model counts %0d packets sent on <%0d,%0d> and %0d with EEP, expected 2 and 1",
                       what, tx_model, CLOSE_SINK, out_sink, eep_model));

  codec_restart(CLOSE_SINK, 32);
  if (behind_block) codec_restart(CLOSE_BLOCK, 32);
endtask

task automatic test_sink_close_after_abort();
  int unsigned limits[2] = '{42, 43};
  int          vcs[3] = '{5, 1, 6};
  int unsigned give_back[4] = '{4, 9, 14, 18};
  int phase;

  // every phase is reported, so the run goes on past a failed one
  if (sb.max_errors < 100) sb.max_errors = 100;
  cfg_route(CLOSE_LA_MCAST, (1 << CLOSE_FREE) | (1 << CLOSE_SINK), MODE_MCAST, 0);
  cfg_route(CLOSE_LA_SINK, 1 << CLOSE_SINK, MODE_SINGLE, 0);
  cfg_route(CLOSE_LA_BLOCK, 1 << CLOSE_BLOCK, MODE_SINGLE, 0);
  tmo_set(CLOSE_SRC, CLOSE_SRC_LIMIT, 0);
  cfg_commit();

  phase = 0;
  foreach (limits[i])
    foreach (vcs[j])
      for (int behind = 0; behind < 2; behind++) begin
        close_phase(limits[i], vcs[j], behind[0], give_back[phase % 4]);
        phase++;
      end

  tmo_set(CLOSE_SRC, 0, 0);
  tmo_set(CLOSE_SINK, 0, 0);
  cfg_commit();
  tmo_check_spills("sink_close_after_abort");
  fault_counters("sink_close_after_abort");
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_closed_test(input string name, output bit handled);
  handled = 1'b1;
  case (name)
    "sink_close_after_abort": test_sink_close_after_abort();
    default:                  handled = 1'b0;
  endcase
endtask
