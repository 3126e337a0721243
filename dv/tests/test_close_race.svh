// ============================================================================
// test_close_race.svh : sink-stall closes racing other ends of a branch
// ============================================================================

// Included in grm_tb_top.

// <2,w> sends a multicast to ports 4 and 8 and <5,w> a packet to port 8
// behind it. The codec of port 8 holds 20 credits on VC w, so the branch to
// port 8 waits for word 21 while its sink timer runs. The branch is then
// ended by a source abort, a flush of port 2 or a link drop of port 8 in
// the cycles around the sink expiry.
localparam int RACE_SRC     = 2;
localparam int RACE_TRIGGER = 3;
localparam int RACE_FREE    = 4;
localparam int RACE_RIVAL   = 5;
localparam int RACE_SIDE    = 7;
localparam int RACE_SINK    = 8;

localparam int RACE_LA_TRIGGER = 103;
localparam int RACE_LA_MCAST   = 101;
localparam int RACE_LA_SIDE    = 107;
localparam int RACE_LA_SINK    = 108;

localparam int RACE_BYTES       = 207;
localparam int RACE_HELD        = 21;
localparam int RACE_CREDITS     = 20;
localparam int RACE_SRC_LIMIT   = 40;
localparam int RACE_STOP        = 400;
localparam int RACE_FLUSH_LIMIT = 64;
localparam int RACE_LINK_LIMIT  = 40;
localparam int RACE_TRIGGER_LEN = 90;
localparam int RACE_RESTORED    = 30;
localparam int RACE_EARLY       = 16;

localparam int RACE_ABORT = 0;
localparam int RACE_FLUSH = 1;
localparam int RACE_LINK  = 2;

localparam longint RACE_NONE = -1;

// ============================================================================
// Race monitor
// ============================================================================
// Cycles are those of the sampling edge. The timer runs and outputs are read
// from the nets between the stall timers and the scheduler.
bit     race_armed = 1'b0;
int     race_vc;
int     race_rx_words;
longint race_anchor;
longint race_src_from;
longint race_sink_from;
longint race_sink_to;
longint race_abort_at;
longint race_close_at  [$];
bit     race_close_2nd [$];
longint race_flush_at;
longint race_ready_fall;
longint race_link_fall;
longint race_eep_at    [NUM_PORTS][$];
int     race_words     [NUM_PORTS];
bit     race_src_was;
bit     race_sink_was;
bit     race_drop;
bit     race_trace = 1'b0;

initial race_trace = $test$plusargs("race_trace");

always @(posedge clk)
  if (race_armed) begin
    bit src_run, sink_run, settled;
    longint now;
    now = longint'(tb_cycle);

    // anchor on the last word before the source stops
    if (rx_valid[RACE_SRC] === 1'b1 && int'(rx_vc[RACE_SRC]) == race_vc &&
        link_up[RACE_SRC] === 1'b1 && port_ready[RACE_SRC] === 1'b1) begin
      race_rx_words++;
      if (race_rx_words == RACE_HELD) race_anchor = now;
    end

    // timer runs up to the first close or abort
    settled = race_abort_at >= 0 || race_close_at.size() != 0 || race_link_fall >= 0;
    src_run = dut.xsch_tmo_src_run[RACE_SRC][race_vc] === 1'b1;
    sink_run = dut.xsch_tmo_sink_run[RACE_SINK][race_vc] === 1'b1;
    if (src_run && !race_src_was && !settled) race_src_from = now;
    if (sink_run && !race_sink_was && !settled) begin
      race_sink_from = now;
      race_sink_to = RACE_NONE;
    end
    if (!sink_run && race_sink_was && race_sink_to < 0) race_sink_to = now;
    race_src_was = src_run;
    race_sink_was = sink_run;

    // timer outputs
    if (dut.tmo_xsch_abort[RACE_SRC].valid === 1'b1 &&
        int'(dut.tmo_xsch_abort[RACE_SRC].vc) == race_vc && race_abort_at < 0)
      race_abort_at = now;
    if (dut.tmo_xsch_close[RACE_SINK].valid === 1'b1 &&
        int'(dut.tmo_xsch_close[RACE_SINK].out_vc) == race_vc) begin
      race_close_at.push_back(now);
      race_close_2nd.push_back(dut.tmo_xsch_close[RACE_SINK].second === 1'b1);
    end

    // flush and port falls
    if (dut.ibuf_tmo_flush[RACE_SRC] === 1'b1 && race_flush_at < 0) race_flush_at = now;
    if (port_ready[RACE_SRC] !== 1'b1 && race_ready_fall < 0) race_ready_fall = now;
    if (link_up[RACE_SINK] !== 1'b1 && race_link_fall < 0) race_link_fall = now;

    // words and EEPs out of the two branches, on port 8 only after a drop
    foreach (race_words[p]) begin
      if (p != RACE_FREE && p != RACE_SINK) continue;
      if (tx_valid[p] !== 1'b1) continue;
      if (p == RACE_SINK && race_drop && (race_link_fall < 0 || now == race_link_fall)) continue;
      race_words[p]++;
      for (int k = 0; k < BYTES_W; k++)
        if (tx_flag[p][k] && tx_data[p][8*k+:8] == CTRL_EEP) race_eep_at[p].push_back(now);
    end

    if (race_trace && (src_run != race_src_was || sink_run != race_sink_was))
      $display("RACE TRACE cycle %0d: source run %0b, sink run %0b", now, src_run, sink_run);
  end

function automatic void race_arm(input int vc, input bit drop);
  race_vc = vc;
  race_drop = drop;
  race_rx_words = 0;
  race_anchor = RACE_NONE;
  race_src_from = RACE_NONE;
  race_sink_from = RACE_NONE;
  race_sink_to = RACE_NONE;
  race_abort_at = RACE_NONE;
  race_close_at.delete();
  race_close_2nd.delete();
  race_flush_at = RACE_NONE;
  race_ready_fall = RACE_NONE;
  race_link_fall = RACE_NONE;
  foreach (race_words[p]) begin
    race_words[p] = 0;
    race_eep_at[p].delete();
  end
  race_src_was = 1'b0;
  race_sink_was = 1'b0;
  race_armed = 1'b1;
endfunction

// First sink close of the phase that is not a second-word close
function automatic longint race_close();
  foreach (race_close_at[i]) if (!race_close_2nd[i]) return race_close_at[i];
  return RACE_NONE;
endfunction

function automatic string race_at(input longint cycle, input longint anchor);
  if (cycle < 0 || anchor < 0) return "none";
  return $sformatf("%0d", cycle - anchor);
endfunction

// ============================================================================
// Phase
// ============================================================================
typedef struct {
  longint anchor;
  longint sink_from;
  longint sink_to;
  longint due;
  longint close_at;
  longint other_at;
  longint credit_at;
  bit     staged;
} race_result_t;

// Other end of the branch in this phase: the abort of <2,w> by its source
// timer or by the flush, or the first cycle of port 8 with link_up low
function automatic longint race_other_end(input int kind);
  return kind == RACE_LINK ? race_link_fall : race_abort_at;
endfunction

task automatic race_wait_until(input longint cycle);
  @(negedge clk);
  while (longint'(tb_cycle) < cycle) @(negedge clk);
endtask

task automatic race_flip_links();
  for (int unsigned address = 0; address < BUF_WORDS; address++)
    dut.g_port[RACE_SRC].u_ibuf.u_lists.u_link_ram.flip_bit(address, 3);
endtask

function automatic bit race_prefix(input grm_packet got, input grm_packet sent, input int len,
                                   input byte unsigned marker);
  if (got.end_marker != marker || got.bytes.size() != len || len > sent.bytes.size()) return 1'b0;
  foreach (got.bytes[i]) if (got.bytes[i] != sent.bytes[i]) return 1'b0;
  return 1'b1;
endfunction

function automatic void race_log_of(input int port, input int vc, output grm_packet got[$]);
  grm_port_ctl ctl;
  ctl = port_ctl(port);
  got.delete();
  foreach (ctl.rx_log[i]) if (ctl.rx_log[i].vc == vc) got.push_back(ctl.rx_log[i]);
endfunction

// Counters of the two branches and of the two inputs against the model
task automatic race_counters(input string what, input int vc);
  int index[$];
  int want[$];
  logic [31:0] value;

  index.push_back(STAT_TX + 8 * RACE_SINK + vc);
  want.push_back(model_packet_count(PACKETS_TX, RACE_SINK, vc));
  index.push_back(STAT_TX + 80 + 8 * RACE_SINK + vc);
  want.push_back(model_packet_count(PACKETS_TX_EEP, RACE_SINK, vc));
  index.push_back(STAT_TX + 8 * RACE_FREE + vc);
  want.push_back(model_packet_count(PACKETS_TX, RACE_FREE, vc));
  index.push_back(STAT_TX + 80 + 8 * RACE_FREE + vc);
  want.push_back(model_packet_count(PACKETS_TX_EEP, RACE_FREE, vc));
  index.push_back(STAT_RX + 8 * RACE_SRC + vc);
  want.push_back(model_packet_count(PACKETS_RX, RACE_SRC, vc));
  index.push_back(STAT_RX + 80 + 8 * RACE_SRC + vc);
  want.push_back(model_packet_count(PACKETS_RX_EEP, RACE_SRC, vc));
  index.push_back(STAT_SPILL + 8 * RACE_SRC + vc);
  want.push_back(model_spill_count(RACE_SRC, vc));
  foreach (index[i]) begin
    tmo_read_counter(index[i], value);
    if ($isunknown(value) || value != 32'(want[i]))
      sb.error($sformatf("%s: counter %0d %s reads %0d, model %0d", what, index[i],
                         stat_name(index[i]), value, want[i]));
  end
endtask

// One race from idle. The multicast and the packet of <5,w> go out at a
// falling edge, and the other end of the branch is placed by when, counted
// from the anchor: the cycle in which word 21 of the multicast is received.
task automatic race_phase(input int kind, input int vc, input int limit, input int when,
                          input bit via_side, input string what, output race_result_t result);
  grm_packet mcast, rival, side, post, got[$];
  grm_port_ctl sink_ctl, src_ctl, rival_ctl, side_ctl, trigger_ctl;
  int gap, delay, eeps_free, eeps_sink, trigger_vc, rival_spills;
  bit trigger, drop;
  longint start, expiry;
  logic [31:0] data;

  sink_ctl = port_ctl(RACE_SINK);
  src_ctl = port_ctl(RACE_SRC);
  rival_ctl = port_ctl(RACE_RIVAL);
  side_ctl = port_ctl(RACE_SIDE);
  trigger_ctl = port_ctl(RACE_TRIGGER);
  result.credit_at = RACE_NONE;
  trigger = kind == RACE_FLUSH && when != RACE_NONE;
  drop = kind == RACE_LINK && when != RACE_NONE;
  trigger_vc = (vc + 1) % NUM_VCS;

  // timers, codecs and logs
  tmo_set(RACE_SRC, kind == RACE_ABORT ? RACE_SRC_LIMIT : 0, 0);
  tmo_set(RACE_SINK, 0, limit);
  cfg_commit();
  src_ctl.pace = 1'b0;
  rival_ctl.pace = 1'b0;
  tmo_clog(RACE_SINK, RACE_CREDITS);
  if (via_side) tmo_clog(RACE_SIDE, 0);
  pipe_log((1 << RACE_FREE) | (1 << RACE_SINK) | (1 << RACE_SIDE), 1'b1);
  if (kind == RACE_LINK) begin
    sink_ctl.loosen_on_down = 1'b1;
    sink_ctl.report_lost = 1'b1;
  end
  eeps_free = tmo_eeps[RACE_FREE][vc];
  eeps_sink = tmo_eeps[RACE_SINK][vc];
  tmo_read_counter(STAT_SPILL + 8 * RACE_RIVAL + vc, data);
  rival_spills = int'(data);

  // A flush needs a read of the upset buffer to be found, so a packet of
  // another VC of port 2 waits for port 3 with its first word out, and its
  // next read comes with the credit given at the chosen cycle.
  if (trigger) begin
    tmo_clog(RACE_TRIGGER, 1);
    send(RACE_SRC, trigger_vc, new_packet(RACE_LA_TRIGGER, RACE_TRIGGER_LEN));
    for (int c = 0; c < 1000 && trigger_ctl.words_on_vc[trigger_vc] == 0; c++) @(posedge clk);
  end
  repeat (20) @(posedge clk);

  // the multicast, stopped after word 21 unless the link drops
  mcast = new_packet(RACE_LA_MCAST, RACE_BYTES);
  rival = new_packet(RACE_LA_SINK, 30 + $urandom_range(30));
  side = new_packet(RACE_LA_SIDE, 20 + $urandom_range(20));
  gap = 2 + $urandom_range(6);
  delay = 4 + $urandom_range(18);
  race_arm(vc, drop);
  @(negedge clk);
  start = longint'(tb_cycle) + 1;
  send(RACE_SRC, vc, kind == RACE_LINK ? mcast : tmo_piece(mcast, 0, RACE_HELD));
  pipe_edge_send_at(RACE_RIVAL, vc, via_side ? side : rival, start + gap);
  if (via_side) send(RACE_RIVAL, vc, rival);
  for (int c = 0; c < 2000 && race_anchor < 0; c++) @(negedge clk);
  if (race_anchor < 0) begin
    sb.error($sformatf("%s: word %0d of the multicast never received", what, RACE_HELD));
    race_armed = 1'b0;
    return;
  end

  // the other end of the branch
  if (trigger) begin
    model_allow_cut(RACE_SRC, 1);
    race_wait_until(race_anchor + when);
    race_flip_links();
    trigger_ctl.depth[trigger_vc] = 32;
    trigger_ctl.drain_pct = 100;
  end
  if (drop) begin
    model_set_uncertain(RACE_SINK, 1);
    race_wait_until(race_anchor + when);
    sink_ctl.link_req = 1'b0;
    @(negedge clk);
    sink_ctl.link_req = 1'b1;
    tmo_wait_up(RACE_SINK, 100, what);
    model_set_uncertain(RACE_SINK, 0);
  end

  // Credit comes back after the sink limit, or soon after an earlier end of
  // the branch, before the timer of the new owner of <8,w> can expire.
  for (int c = 0; c < 1000 && race_sink_from < 0; c++) @(negedge clk);
  forever begin
    expiry = race_sink_from < 0 ? race_anchor + limit : race_sink_from + limit;
    if (race_other_end(kind) >= 0 && race_other_end(kind) + 8 < expiry)
      expiry = race_other_end(kind) + 8;
    if (longint'(tb_cycle) >= expiry + delay) break;
    @(negedge clk);
  end
  result.credit_at = longint'(tb_cycle);
  sink_ctl.drain_pct = 100;
  if (via_side) begin
    side_ctl.depth[vc] = 32;
    side_ctl.drain_pct = 100;
  end

  // a new owner of <8,w> on the restored link
  post = null;
  if (drop) begin
    race_wait_until(race_link_fall + RACE_RESTORED);
    post = new_packet(RACE_LA_SINK, 30 + $urandom_range(30));
    send(RACE_RIVAL, vc, post);
  end

  // rest of the stopped packet, or the flush over
  if (kind == RACE_ABORT) begin
    race_wait_until(race_anchor + RACE_STOP);
    send(RACE_SRC, vc, tmo_piece(mcast, RACE_HELD, mcast.words.size() - RACE_HELD));
  end
  if (trigger) begin
    tmo_wait_ready(RACE_SRC, 1'b1, 5000, what);
    apb_read(REG_ERROR, data);
    if (!data[ERR_INTEGRITY]) sb.error($sformatf("%s: ERROR.INTEGRITY not set", what));
    apb_write(REG_ERROR, 32'(1) << ERR_INTEGRITY);
  end
  expect_quiet(what);
  race_armed = 1'b0;
  if (kind == RACE_FLUSH) model_allow_cut(RACE_SRC, 0);

  // The expiry is due limit cycles after the run starts, and it is staged
  // when the run still holds in the cycle of the other end.
  result.anchor = race_anchor;
  result.sink_from = race_sink_from;
  result.sink_to = race_sink_to;
  result.due = race_sink_from < 0 ? RACE_NONE : race_sink_from + limit;
  result.close_at = race_close();
  result.other_at = race_other_end(kind);
  result.staged = result.due >= 0 && result.other_at >= result.sink_from &&
                  (result.sink_to < 0 || result.sink_to > result.other_at);
  $display("CLOSE RACE %s: from word %0d in, sink run %s to %s, source run %s, abort %s, flush %s, port_ready %s, link_up %s, sink close %s, credit %s, %s",
           what, RACE_HELD, race_at(race_sink_from, race_anchor),
           race_at(race_sink_to, race_anchor), race_at(race_src_from, race_anchor),
           race_at(race_abort_at, race_anchor), race_at(race_flush_at, race_anchor),
           race_at(race_ready_fall, race_anchor), race_at(race_link_fall, race_anchor),
           race_at(result.close_at, race_anchor), race_at(result.credit_at, race_anchor),
           result.staged ? $sformatf("sink expiry due %0d cycles after the other end",
                                     result.due - result.other_at)
                         : "sink expiry not raced");
  if (result.close_at >= 0 && result.close_at != result.due)
    sb.error($sformatf("%s: sink close %0d cycles from word %0d in, due at %s", what,
                       result.close_at - race_anchor, RACE_HELD,
                       race_at(result.due, race_anchor)));

  // port 8: the branch ends once, then the packet of <5,w> whole
  race_log_of(RACE_SINK, vc, got);
  if (drop) begin
    int words;
    bit kept;

    // The packet of <5,w> is spilled when the drop closed it as the owner
    // of <8,w>, and whole otherwise. The later packet is always whole.
    kept = got.size() == 2;
    words = post.words.size() + (kept ? rival.words.size() : 0);
    if (race_eep_at[RACE_SINK].size() != 0)
      sb.error($sformatf("%s: %0d EEPs on port %0d after its link came back, first %0d cycles from word %0d in",
                         what, race_eep_at[RACE_SINK].size(), RACE_SINK,
                         race_eep_at[RACE_SINK][0] - race_anchor, RACE_HELD));
    if (got.size() < 1 || got.size() > 2 ||
        (kept && !race_prefix(got[0], rival, rival.bytes.size(), CTRL_EOP)) ||
        !race_prefix(got[got.size() - 1], post, post.bytes.size(), CTRL_EOP))
      sb.error($sformatf("%s: %0d deliveries on <%0d,%0d> after the link came back, expected the later packet of <%0d,%0d> whole, after the first one whole or alone",
                         what, got.size(), RACE_SINK, vc, RACE_RIVAL, vc));
    else if (race_words[RACE_SINK] != words)
      sb.error($sformatf("%s: %0d words on port %0d after its link came back, expected %0d",
                         what, race_words[RACE_SINK], RACE_SINK, words));
    tmo_read_counter(STAT_SPILL + 8 * RACE_RIVAL + vc, data);
    if (int'(data) - rival_spills != (kept ? 0 : 1))
      sb.error($sformatf("%s: %0d spills counted on <%0d,%0d>, expected %0d", what,
                         int'(data) - rival_spills, RACE_RIVAL, vc, kept ? 0 : 1));
  end else begin
    if (got.size() != 2)
      sb.error($sformatf("%s: %0d deliveries on <%0d,%0d>, expected the branch cut and the packet of <%0d,%0d>",
                         what, got.size(), RACE_SINK, vc, RACE_RIVAL, vc));
    else if (!race_prefix(got[0], mcast, 8 * RACE_CREDITS, CTRL_EEP))
      sb.error($sformatf("%s: first delivery on <%0d,%0d> is %0d bytes + %s, expected the multicast cut after %0d bytes",
                         what, RACE_SINK, vc, got[0].bytes.size(),
                         got[0].end_marker == CTRL_EEP ? "EEP" : "EOP", 8 * RACE_CREDITS));
    else if (!race_prefix(got[1], rival, rival.bytes.size(), CTRL_EOP))
      sb.error($sformatf("%s: second delivery on <%0d,%0d> is %0d bytes + %s, expected the packet of <%0d,%0d> whole",
                         what, RACE_SINK, vc, got[1].bytes.size(),
                         got[1].end_marker == CTRL_EEP ? "EEP" : "EOP", RACE_RIVAL, vc));
    if (tmo_eeps[RACE_SINK][vc] - eeps_sink != 1)
      sb.error($sformatf("%s: %0d EEP words on <%0d,%0d>, expected 1", what,
                         tmo_eeps[RACE_SINK][vc] - eeps_sink, RACE_SINK, vc));
  end
  foreach (sink_ctl.rx_log[i])
    if (sink_ctl.rx_log[i].vc != vc)
      sb.error($sformatf("%s: delivery on <%0d,%0d>, expected none", what, RACE_SINK,
                         sink_ctl.rx_log[i].vc));

  // port 4: its branch ends with its own EEP, or whole when nothing stopped
  race_log_of(RACE_FREE, vc, got);
  if (kind == RACE_LINK) begin
    if (got.size() != 1 || !race_prefix(got[0], mcast, RACE_BYTES, CTRL_EOP))
      sb.error($sformatf("%s: port %0d did not get the multicast once and whole", what,
                         RACE_FREE));
  end else begin
    if (got.size() != 1 || !race_prefix(got[0], mcast, 8 * RACE_HELD, CTRL_EEP))
      sb.error($sformatf("%s: port %0d did not get the multicast once, cut after %0d bytes",
                         what, RACE_FREE, 8 * RACE_HELD));
    if (tmo_eeps[RACE_FREE][vc] - eeps_free != 1)
      sb.error($sformatf("%s: %0d EEP words on <%0d,%0d>, expected 1", what,
                         tmo_eeps[RACE_FREE][vc] - eeps_free, RACE_FREE, vc));
  end

  // port 7: the packet ahead of the one to port 8, whole
  if (via_side) begin
    race_log_of(RACE_SIDE, vc, got);
    if (got.size() != 1 || !race_prefix(got[0], side, side.bytes.size(), CTRL_EOP))
      sb.error($sformatf("%s: port %0d did not get the packet of <%0d,%0d> once and whole",
                         what, RACE_SIDE, RACE_RIVAL, vc));
  end

  // Port 8 restarts with its branches still loose, so that a packet spilled
  // by the drop stays one that the model may count as spilled or not.
  race_counters(what, vc);
  pipe_log((1 << RACE_FREE) | (1 << RACE_SINK) | (1 << RACE_SIDE), 1'b0);
  codec_restart(RACE_SINK, 32);
  sink_ctl.drain_pct = 100;
  sink_ctl.loosen_on_down = 1'b0;
  sink_ctl.report_lost = 1'b0;
  if (via_side) codec_restart(RACE_SIDE, 32);
  if (trigger) codec_restart(RACE_TRIGGER, 32);
endtask

task automatic race_setup();
  cfg_route(RACE_LA_MCAST, (1 << RACE_FREE) | (1 << RACE_SINK), MODE_MCAST, 0);
  cfg_route(RACE_LA_SINK, 1 << RACE_SINK, MODE_SINGLE, 0);
  cfg_route(RACE_LA_SIDE, 1 << RACE_SIDE, MODE_SINGLE, 0);
  cfg_route(RACE_LA_TRIGGER, 1 << RACE_TRIGGER, MODE_SINGLE, 0);
  cfg_commit();
  sb.max_errors = 20;
endtask

task automatic race_teardown(input string what);
  grm_port_ctl src_ctl, rival_ctl;
  src_ctl = port_ctl(RACE_SRC);
  rival_ctl = port_ctl(RACE_RIVAL);
  tmo_set(RACE_SRC, 0, 0);
  tmo_set(RACE_SINK, 0, 0);
  cfg_commit();
  src_ctl.pace = 1'b1;
  rival_ctl.pace = 1'b1;
  fault_counters(what);
endtask

// The sweep must have raced the sink expiry from before the other end to
// two cycles after it
function automatic void race_check_reach(input string what, input race_result_t results[$]);
  bit seen[int];
  string got;
  got = "";
  foreach (results[i])
    if (results[i].staged) begin
      longint offset;
      offset = results[i].due - results[i].other_at;
      seen[offset < -1 ? -1 : int'(offset)] = 1'b1;
    end
  foreach (seen[o]) got = {got, $sformatf(" %0d", o)};
  for (int o = -1; o <= 2; o++)
    if (!seen.exists(o))
      sb.error($sformatf("%s: no phase had the sink expiry due %0d cycles after the other end (reached:%s, where -1 stands for -1 and earlier)",
                         what, o, got == "" ? " none" : got));
endfunction

// ============================================================================
// sink_close_abort_sweep
// ============================================================================
// TIMEOUT_SRC[2] = 40 and TIMEOUT_SINK[8] from 34 to 46, which places the
// sink expiry of <8,w> from before the source abort of <2,w> to two cycles
// and more after it. The packet of <5,w> goes to port 8 directly, and in a
// second sweep behind a packet to port 7, whose codec gives no credit, so
// that it takes <8,w> as its next connection.
task automatic test_sink_close_abort_sweep();
  race_result_t result;
  race_result_t results[$];
  int vc;

  race_setup();
  vc = $urandom_range(NUM_VCS - 1);
  $display("CLOSE RACE sink_close_abort_sweep on VC %0d", vc);
  for (int via_side = 0; via_side < 2; via_side++) begin
    results.delete();
    for (int limit = 34; limit <= 46; limit++) begin
      race_phase(RACE_ABORT, vc, limit, RACE_NONE, via_side != 0,
                 $sformatf("sink_close_abort_sweep, sink limit %0d%s", limit,
                           via_side != 0 ? ", next connection" : ""), result);
      results.push_back(result);
    end
    race_check_reach($sformatf("sink_close_abort_sweep%s", via_side != 0 ? ", next connection" : ""),
                     results);
  end
  race_teardown("sink_close_abort_sweep");
endtask

// ============================================================================
// sink_close_flush_race
// ============================================================================
// No source limit, TIMEOUT_SINK[8] = 64, and a buffer integrity error in
// port 2 whose flush aborts <2,w>. Two early and late flushes give the delay
// from the upset to the abort and the cycle of the sink close, and the
// sweep then places the abort from four cycles after to four before it.
task automatic test_sink_close_flush_race();
  race_result_t early, late, result;
  race_result_t results[$];
  longint lag, close;
  int vc;

  race_setup();
  vc = $urandom_range(NUM_VCS - 1);
  $display("CLOSE RACE sink_close_flush_race on VC %0d", vc);
  race_phase(RACE_FLUSH, vc, RACE_FLUSH_LIMIT, RACE_EARLY, 1'b0,
             "sink_close_flush_race, early flush", early);
  race_phase(RACE_FLUSH, vc, RACE_FLUSH_LIMIT, RACE_FLUSH_LIMIT + 40, 1'b0,
             "sink_close_flush_race, late flush", late);
  if (early.other_at < 0 || late.close_at < 0) begin
    sb.error("sink_close_flush_race: no abort after the early flush or no sink close before the late one");
    race_teardown("sink_close_flush_race");
    return;
  end
  lag = early.other_at - early.anchor - RACE_EARLY;
  close = late.close_at - late.anchor;
  for (int offset = -4; offset <= 4; offset++) begin
    race_phase(RACE_FLUSH, vc, RACE_FLUSH_LIMIT, int'(close - offset - lag), 1'b0,
               $sformatf("sink_close_flush_race, abort aimed %0d cycles before the sink close",
                         offset), result);
    results.push_back(result);
  end
  race_check_reach("sink_close_flush_race", results);
  race_teardown("sink_close_flush_race");
endtask

// ============================================================================
// sink_close_link_race
// ============================================================================
// No source limit, TIMEOUT_SINK[8] = 40 and the whole multicast sent. Port 8
// drops its link for one cycle, the shortest drop that the codec and the
// router both see, with its start swept from eight cycles before the sink
// close to four after it. The close comes from a first phase without a drop.
task automatic test_sink_close_link_race();
  race_result_t calm, result;
  race_result_t results[$];
  longint close;
  int vc;

  race_setup();
  vc = $urandom_range(NUM_VCS - 1);
  $display("CLOSE RACE sink_close_link_race on VC %0d", vc);
  race_phase(RACE_LINK, vc, RACE_LINK_LIMIT, RACE_NONE, 1'b0, "sink_close_link_race, no drop",
             calm);
  if (calm.close_at < 0) begin
    sb.error("sink_close_link_race: no sink close without a drop");
    race_teardown("sink_close_link_race");
    return;
  end
  close = calm.close_at - calm.anchor;
  for (int offset = -8; offset <= 4; offset++) begin
    race_phase(RACE_LINK, vc, RACE_LINK_LIMIT, int'(close + offset - 2), 1'b0,
               $sformatf("sink_close_link_race, drop aimed %0d cycles from the sink close",
                         offset), result);
    results.push_back(result);
  end
  race_check_reach("sink_close_link_race", results);
  race_teardown("sink_close_link_race");
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_close_race_test(input string name, output bit handled);
  handled = 1'b1;
  case (name)
    "sink_close_abort_sweep": test_sink_close_abort_sweep();
    "sink_close_flush_race":  test_sink_close_flush_race();
    "sink_close_link_race":   test_sink_close_link_race();
    default:                  handled = 1'b0;
  endcase
endtask
