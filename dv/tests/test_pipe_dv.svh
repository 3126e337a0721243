// ============================================================================
// test_pipe_dv.svh : matcher pipeline aborts, link losses and stress
// ============================================================================

// Included in grm_tb_top.

localparam int PIPE_LA_ABORT = 143;
localparam int PIPE_LA_DOWN  = 144;
localparam int PIPE_LA_FORK  = 145;
localparam int PIPE_LA_RUN   = 146;

localparam int unsigned PIPE_STRESS_ROUNDS  = 8;
localparam int unsigned PIPE_STRESS_PACKETS = 160;
localparam int unsigned PIPE_RUN_DEPTH      = 8;

// ============================================================================
// Helpers
// ============================================================================
// Bytes that a branch carries before the EEP when its packet is closed after
// the given number of input words. A deleting branch holds back the last
// seven bytes, and the close discards them.
function automatic int pipe_cut_bytes(input int words, input bit deleted);
  return deleted ? 8 * (words - 1) : 8 * words;
endfunction

// The logged EEP deliveries of a sent packet on one output VC must be exactly
// one, ending after the given number of input words
function automatic void pipe_check_cut(input string what, input int sink, input int out_vc,
                                       input grm_packet sent, input bit deleted,
                                       input int words);
  grm_port_ctl ctl;
  int want, found, skip;
  string lengths;

  ctl = port_ctl(sink);
  want = pipe_cut_bytes(words, deleted);
  skip = deleted ? 1 : 0;
  found = 0;
  lengths = "";
  foreach (ctl.rx_log[i]) begin
    grm_packet got;
    bit same;
    got = ctl.rx_log[i];
    if (got.vc != out_vc || got.end_marker != CTRL_EEP) continue;
    same = got.bytes.size() + skip <= sent.bytes.size();
    if (same)
      foreach (got.bytes[j])
        if (got.bytes[j] != sent.bytes[j + skip]) same = 1'b0;
    if (!same) continue;
    if (got.bytes.size() == want) found++;
    lengths = {lengths, $sformatf(" %0d", got.bytes.size())};
  end
  if (found != 1)
    sb.error($sformatf("%s: cut packet on <%0d,%0d> not delivered once with %0d bytes before its EEP (EEP deliveries of it, in bytes:%s)",
                       what, sink, out_vc, want, lengths == "" ? " none" : lengths));
endfunction

task automatic pipe_wait_eep(input string what, input int port, input int vc, input int eeps,
                             input int unsigned timeout);
  for (int unsigned c = 0; c < timeout && tmo_eeps[port][vc] == eeps; c++) @(posedge clk);
  if (tmo_eeps[port][vc] == eeps)
    sb.error($sformatf("%s: no EEP on <%0d,%0d> within %0d cycles, the source timer never expired",
                       what, port, vc, timeout));
endtask

function automatic void pipe_check_eep_count(input string what, input int port, input int vc,
                                             input int eeps, input int count);
  if (tmo_eeps[port][vc] - eeps != count)
    sb.error($sformatf("%s: %0d EEPs on <%0d,%0d>, expected %0d", what,
                       tmo_eeps[port][vc] - eeps, port, vc, count));
endfunction

// Every packet of an input VC that the model ended with EEP at a link loss
// shows as one logged EEP delivery on the output VC that its branch takes.
// The log is counted, not the EEP words on the pins, because a deleting
// branch carries the closing EEP at byte 7.
function automatic void pipe_check_closed(input string what, input int in_port, input int in_vc,
                                          input int rx_eeps, input int out_port,
                                          input int out_vc);
  grm_port_ctl ctl;
  int closed, logged;

  ctl = port_ctl(out_port);
  closed = model_packet_count(PACKETS_RX_EEP, in_port, in_vc) - rx_eeps;
  logged = 0;
  foreach (ctl.rx_log[i])
    if (ctl.rx_log[i].vc == out_vc && ctl.rx_log[i].end_marker == CTRL_EEP) logged++;
  if (logged != closed)
    sb.error($sformatf("%s: %0d EEP deliveries on <%0d,%0d> for %0d packets of <%0d,%0d> ended at the link loss",
                       what, logged, out_port, out_vc, closed, in_port, in_vc));
endfunction

function automatic void pipe_log(input int ports, input bit on);
  for (int p = 1; p < NUM_PORTS; p++)
    if (ports[p]) begin
      port_ctl(p).rx_log.delete();
      port_ctl(p).log_rx = on;
    end
endfunction

// ============================================================================
// pipe_abort_inflight
// ============================================================================
// The source of <1,5> sends the first words of a packet to port 4 and stops.
// The codec of port 4 holds two credits per VC, and for a swept time it
// returns none on the packet's output VC, so later words wait in the buffer
// and the source timer must not run. Once the last word is granted the timer
// of a few cycles expires with that grant and the grants of other traffic in
// flight. One-word packets keep the other VCs of port 1 busy, because a
// packet of one word is never open and the short limit cannot cut it. Port 3
// waits for the same output VC, and port 2 loads the output port.
task automatic pipe_abort_round(input int unsigned limit, input int words,
                                input int unsigned hold, input bit deleted);
  localparam int SRC   = 1;
  localparam int VC    = 5;
  localparam int SINK  = 4;
  localparam int RIVAL = 3;
  grm_port_ctl sink_ctl;
  grm_packet pkt;
  int out_vc, cuts, eeps;
  string what;

  what = $sformatf("pipe_abort_inflight, limit %0d, %0d words, held %0d cycles%s", limit, words,
                   hold, deleted ? ", deleted" : "");
  sink_ctl = port_ctl(SINK);
  out_vc = model_out_vc(SRC, VC, SINK);
  sink_ctl.rx_log.delete();
  sink_ctl.log_rx = 1'b1;
  cuts = model_cut_count();
  eeps = tmo_eeps[SINK][out_vc];

  // the first words, back to back
  pkt = new_packet(deleted ? SINK : PIPE_LA_ABORT, 8 * words + 60);
  if (hold != 0) sink_ctl.starve[out_vc] = 1'b1;
  send(SRC, VC, tmo_piece(pkt, 0, words));
  tmo_wait_sent(SRC);

  // other traffic on both ports
  for (int i = 0; i < 12; i++) begin
    for (int v = 0; v < 3; v++)
      send(SRC, v, new_packet(i % 2 == 0 ? SINK : PIPE_LA_ABORT, 1 + $urandom_range(6)));
    send(SRC, 3, new_packet(6, 1 + $urandom_range(6)));
  end
  send(RIVAL, VC, new_packet(PIPE_LA_ABORT, 50));
  send(2, 6, new_packet(SINK, 150));
  send(2, 7, new_packet(PIPE_LA_ABORT, 150));

  if (hold != 0) begin
    repeat (hold) @(posedge clk);
    sink_ctl.starve[out_vc] = 1'b0;
  end
  pipe_wait_eep(what, SINK, out_vc, eeps, 2000);

  // The rest is spilled, and the next packet of the VC is whole. It is sent
  // alone, because words of the VC spaced out by other VCs would let the
  // short limit cut it.
  send(SRC, VC, tmo_piece(pkt, words, pkt.words.size() - words));
  tmo_wait_sent(SRC);
  send(SRC, VC, new_packet(SINK, 33));
  expect_quiet(what);
  sink_ctl.log_rx = 1'b0;

  tmo_check_cuts(what, cuts, 1);
  pipe_check_eep_count(what, SINK, out_vc, eeps, 1);
  pipe_check_cut(what, SINK, out_vc, pkt, deleted, words);
endtask

task automatic test_pipe_abort_inflight();
  int unsigned limits[2] = '{2, 4};
  int unsigned holds[3] = '{0, 3, 40};

  cfg_route(PIPE_LA_ABORT, 1 << 4, MODE_SINGLE, 0);
  cfg_commit();
  codec_restart(4, 2);
  port_ctl(1).pace = 1'b0;

  foreach (limits[l]) begin
    tmo_set(1, limits[l], 0);
    cfg_commit();
    for (int words = 1; words <= 6; words++)
      foreach (holds[h])
        pipe_abort_round(limits[l], words, holds[h], words >= 2 && (words + h) % 2 == 0);
  end

  tmo_set(1, 0, 0);
  cfg_commit();
  tmo_check_spills("pipe_abort_inflight");
  fault_counters("pipe_abort_inflight");
  codec_restart(4, 32);
  port_ctl(1).pace = 1'b1;
endtask

// ============================================================================
// pipe_down_inflight
// ============================================================================
// Output side: the link of port 5 falls at a swept cycle after the first
// word of a packet from <1,7> to it, with grants in flight to the port from
// three inputs and out of it to ports 6 and 7. Port 5's open input packets
// must end with EEP after the words it accepted, and what was under way to
// port 5 may arrive whole or not at all.
task automatic pipe_down_output(input int offset, inout int closed_total);
  localparam int DOWN = 5;
  grm_packet mark;
  int closed;
  int rx_eeps[2];
  string what;

  what = $sformatf("pipe_down_inflight, port %0d down %0d cycles after the first word to it",
                   DOWN, offset + 4);
  closed = model_count(COUNT_CLOSED);
  foreach (rx_eeps[v]) rx_eeps[v] = model_packet_count(PACKETS_RX_EEP, DOWN, v);
  pipe_log((1 << 6) | (1 << 7), 1'b1);

  send(DOWN, 0, new_packet(6, 240));
  send(DOWN, 1, new_packet(PIPE_LA_FORK, 240));
  send(3, 1, new_packet(DOWN, 160));
  send(3, 2, new_packet(PIPE_LA_DOWN, 160));
  send(1, 0, new_packet(6, 100));
  mark = new_packet(offset % 2 == 0 ? DOWN : PIPE_LA_DOWN, 200);
  send(1, 7, mark);
  send(2, 7, new_packet(DOWN, 40));

  for (int c = 0; c < 2000 && mark.first_cycle < 0; c++) @(posedge clk);
  while (longint'(tb_cycle) < mark.first_cycle + 4 + offset) @(posedge clk);
  model_set_uncertain(DOWN, 1);
  port_ctl_h[DOWN].link_req = 1'b0;
  repeat (30) @(posedge clk);
  port_ctl_h[DOWN].link_req = 1'b1;
  wait_port_up(DOWN);
  model_set_uncertain(DOWN, 0);
  wait_quiet(20000);

  // every path through the port again
  send(1, 7, new_packet(DOWN, 33));
  send(2, 7, new_packet(PIPE_LA_DOWN, 45));
  send(3, 1, new_packet(DOWN, 9));
  send(DOWN, 0, new_packet(6, 20));
  send(DOWN, 1, new_packet(PIPE_LA_FORK, 27));
  expect_quiet(what);
  closed_total += model_count(COUNT_CLOSED) - closed;
  pipe_check_closed(what, DOWN, 0, rx_eeps[0], 6, 0);
  pipe_check_closed(what, DOWN, 1, rx_eeps[1], 6, 1);
  pipe_check_closed(what, DOWN, 1, rx_eeps[1], 7, 1);
  pipe_log((1 << 6) | (1 << 7), 1'b0);
endtask

// Input side: the link of port 2 falls at a swept cycle after the first word
// of a packet from <2,0> to port 4, with packets of <2,1> (multicast to ports
// 6 and 7, deleted on 7) and <2,2> under way, a rival for the same output VC
// of port 4, and traffic into port 2.
task automatic pipe_down_input(input int offset, inout int closed_total);
  localparam int DOWN = 2;
  grm_packet mark;
  int closed;
  int rx_eeps[3];
  string what;

  what = $sformatf("pipe_down_inflight, port %0d down %0d cycles after its first word", DOWN,
                   offset + 4);
  closed = model_count(COUNT_CLOSED);
  foreach (rx_eeps[v]) rx_eeps[v] = model_packet_count(PACKETS_RX_EEP, DOWN, v);
  pipe_log((1 << 4) | (1 << 6) | (1 << 7), 1'b1);

  mark = new_packet(offset % 2 == 0 ? 4 : PIPE_LA_ABORT, 200);
  send(DOWN, 0, mark);
  send(DOWN, 1, new_packet(PIPE_LA_FORK, 220));
  send(DOWN, 2, new_packet(6, 180));
  send(3, 0, new_packet(4, 60));
  send(8, 1, new_packet(6, 120));
  send(7, 5, new_packet(DOWN, 150));

  for (int c = 0; c < 2000 && mark.first_cycle < 0; c++) @(posedge clk);
  while (longint'(tb_cycle) < mark.first_cycle + 4 + offset) @(posedge clk);
  model_set_uncertain(DOWN, 1);
  port_ctl_h[DOWN].link_req = 1'b0;
  repeat (30) @(posedge clk);
  port_ctl_h[DOWN].link_req = 1'b1;
  wait_port_up(DOWN);
  model_set_uncertain(DOWN, 0);
  wait_quiet(20000);

  send(DOWN, 0, new_packet(4, 30));
  send(DOWN, 1, new_packet(PIPE_LA_FORK, 30));
  send(3, 0, new_packet(PIPE_LA_ABORT, 25));
  send(7, 5, new_packet(DOWN, 40));
  expect_quiet(what);
  closed_total += model_count(COUNT_CLOSED) - closed;
  pipe_check_closed(what, DOWN, 0, rx_eeps[0], 4, 0);
  pipe_check_closed(what, DOWN, 1, rx_eeps[1], 6, 1);
  pipe_check_closed(what, DOWN, 1, rx_eeps[1], 7, 1);
  pipe_check_closed(what, DOWN, 2, rx_eeps[2], 6, 2);
  pipe_log((1 << 4) | (1 << 6) | (1 << 7), 1'b0);
endtask

task automatic test_pipe_down_inflight();
  int closed;

  cfg_route(PIPE_LA_ABORT, 1 << 4, MODE_SINGLE, 0);
  cfg_route(PIPE_LA_DOWN, 1 << 5, MODE_SINGLE, 0);
  cfg_route(PIPE_LA_FORK, (1 << 6) | (1 << 7), MODE_MCAST, 1 << 7);
  cfg_commit();
  for (int p = 1; p < NUM_PORTS; p++) begin
    port_ctl(p).pace = 1'b0;
    port_ctl(p).loosen_on_down = 1'b1;
  end

  closed = 0;
  for (int offset = 0; offset < 12; offset++) pipe_down_output(offset, closed);
  if (closed == 0)
    sb.error("pipe_down_inflight: no packet of port 5 was open when its link fell");
  $display("PIPE DOWN output side: %0d input packets of port 5 ended with EEP", closed);
  fault_counters("pipe_down_inflight, output side");

  closed = 0;
  for (int offset = 0; offset < 12; offset++) pipe_down_input(offset, closed);
  if (closed == 0)
    sb.error("pipe_down_inflight: no packet of port 2 was open when its link fell");
  $display("PIPE DOWN input side: %0d input packets of port 2 ended with EEP", closed);
  fault_counters("pipe_down_inflight, input side");

  for (int p = 1; p < NUM_PORTS; p++) begin
    port_ctl(p).pace = 1'b1;
    port_ctl(p).loosen_on_down = 1'b0;
  end
endtask

// ============================================================================
// pipe_source_run
// ============================================================================
// Source limits of two to four cycles on <1,4>, which sends to port 3 at line
// rate. Gaps on the pins stay within the limit, and a word in the write path
// or in the buffer behind a slow output keeps the timer stopped. One gap
// longer than the limit must cut the packet after exactly the words before
// it, also when those words wait in the buffer through the gap and are read
// by following its links.
task automatic pipe_run_stream(input int unsigned limit, input bit slow, input string what);
  localparam int SRC  = 1;
  localparam int VC   = 4;
  localparam int SINK = 3;
  int out_vc, cuts, eeps;

  out_vc = model_out_vc(SRC, VC, SINK);
  cuts = model_cut_count();
  eeps = tmo_eeps[SINK][out_vc];
  pipe_gap_clear(SRC, VC);
  port_ctl_h[SINK].withhold_pct = slow ? 60 : 0;

  for (int i = 0; i < 6; i++)
    send(SRC, VC, new_packet(i % 2 == 0 ? SINK : PIPE_LA_RUN,
                             slow ? 200 + $urandom_range(100) : 64 + $urandom_range(240)));
  if (slow) begin
    repeat (100) @(posedge clk);
    port_ctl_h[SINK].starve[out_vc] = 1'b1;
    repeat (60) @(posedge clk);
    port_ctl_h[SINK].starve[out_vc] = 1'b0;
  end
  expect_quiet(what);
  port_ctl_h[SINK].withhold_pct = 0;

  $display("%s: largest gap %0d cycles on the pins", what, pipe_rx_gap[SRC][VC]);
  if (!slow && pipe_rx_gap[SRC][VC] > limit)
    sb.error($sformatf("%s: a gap of %0d cycles on the pins, so the source did not run at line rate",
                       what, pipe_rx_gap[SRC][VC]));
  tmo_check_cuts(what, cuts, 0);
  pipe_check_eep_count(what, SINK, out_vc, eeps, 0);
endtask

task automatic pipe_run_gap(input int unsigned limit, input int words, input bit held,
                            input bit deleted, input string what);
  localparam int SRC  = 1;
  localparam int VC   = 4;
  localparam int SINK = 3;
  grm_packet pkt;
  int out_vc, cuts, eeps;
  longint released;

  out_vc = model_out_vc(SRC, VC, SINK);
  cuts = model_cut_count();
  eeps = tmo_eeps[SINK][out_vc];
  released = 0;
  port_ctl_h[SINK].rx_log.delete();
  port_ctl_h[SINK].log_rx = 1'b1;

  pkt = new_packet(deleted ? SINK : PIPE_LA_RUN, 8 * words + 100);
  if (held) port_ctl_h[SINK].starve[out_vc] = 1'b1;
  pipe_gap_clear(SRC, VC);
  send(SRC, VC, tmo_piece(pkt, 0, words));
  tmo_wait_sent(SRC);
  repeat (limit + 40) @(posedge clk);
  if (pipe_rx_gap[SRC][VC] > longint'(limit))
    sb.error($sformatf("%s: a gap of %0d cycles on the pins before the pause, so the cut is not fixed",
                       what, pipe_rx_gap[SRC][VC]));
  if (held) begin
    repeat (2 * limit + 20) @(posedge clk);
    port_ctl_h[SINK].starve[out_vc] = 1'b0;
    released = longint'(tb_cycle);
  end
  pipe_wait_eep(what, SINK, out_vc, eeps, 1000);

  // A held case needs more words than the codec credits on hand, or the
  // EEP and not a word is the one that waits for the starve.
  if (held && tmo_eeps[SINK][out_vc] != eeps && tmo_eep_after[SINK][out_vc] < released)
    sb.error($sformatf("%s: last word on the pins in cycle %0d, before the credit release in cycle %0d, so no word was held in the buffer",
                       what, tmo_eep_after[SINK][out_vc], released));
  if (tmo_eeps[SINK][out_vc] != eeps &&
      tmo_eep_cycle[SINK][out_vc] - tmo_eep_after[SINK][out_vc] > longint'(limit + TMO_BOUND))
    sb.error($sformatf("%s: EEP %0d cycles after the last word, bound %0d", what,
                       tmo_eep_cycle[SINK][out_vc] - tmo_eep_after[SINK][out_vc],
                       limit + TMO_BOUND));

  send(SRC, VC, tmo_piece(pkt, words, pkt.words.size() - words));
  send(SRC, VC, new_packet(PIPE_LA_RUN, 41));
  expect_quiet(what);
  port_ctl_h[SINK].log_rx = 1'b0;

  tmo_check_cuts(what, cuts, 1);
  pipe_check_eep_count(what, SINK, out_vc, eeps, 1);
  pipe_check_cut(what, SINK, out_vc, pkt, deleted, words);
endtask

task automatic test_pipe_source_run();
  cfg_route(PIPE_LA_RUN, 1 << 3, MODE_SINGLE, 0);
  cfg_commit();
  codec_restart(3, PIPE_RUN_DEPTH);
  port_ctl(1).pace = 1'b1;

  for (int unsigned limit = 2; limit <= 4; limit++) begin
    string label;
    label = $sformatf("pipe_source_run, limit %0d", limit);
    tmo_set(1, limit, 0);
    cfg_commit();
    pipe_run_stream(limit, 1'b0, {label, ", free output"});
    pipe_run_stream(limit, 1'b1, {label, ", slow output"});
    for (int i = 0; i < 4; i++) begin
      int words;
      words = 4 + 4 * i + $urandom_range(3);
      pipe_run_gap(limit, words, 1'b0, i % 2 != 0,
                   $sformatf("%s, gap after %0d words", label, words));
      pipe_run_gap(limit, words + int'(PIPE_RUN_DEPTH), 1'b1, i % 2 == 0,
                   $sformatf("%s, gap after %0d words held in the buffer", label,
                             words + int'(PIPE_RUN_DEPTH)));
    end
  end

  // Limit 1 with the words before the gap sent back to back, because a gap
  // of two cycles at line rate may already cut. They stay within the quota,
  // and a held case still sends more words than the codec credits.
  tmo_set(1, 1, 0);
  cfg_commit();
  port_ctl(1).pace = 1'b0;
  for (int i = 0; i < 4; i++) begin
    int words;
    string label;
    words = i % 2 != 0 ? int'(PIPE_RUN_DEPTH) + 3 + i + $urandom_range(2)
                       : 2 + 3 * i + $urandom_range(2);
    label = $sformatf("pipe_source_run, limit 1, gap after %0d words%s", words,
                      i % 2 != 0 ? " held in the buffer" : "");
    pipe_run_gap(1, words, i % 2 != 0, i % 2 == 0, label);
  end

  // edge of the cut when the last word before the pause waits for credit
  codec_restart(3, 32);
  pipe_edge_limits(1, 1'b1, "pipe_source_run, head held for credit");
  pipe_edge_limits(3, 1'b1, "pipe_source_run, third word held for credit");
  port_ctl(1).pace = 1'b1;
  port_ctl(3).drain_pct = 100;

  tmo_set(1, 0, 0);
  cfg_commit();
  tmo_check_spills("pipe_source_run");
  fault_counters("pipe_source_run");
  codec_restart(3, 32);
endtask

// ============================================================================
// pipe_stress
// ============================================================================
// Random traffic from every link port on every VC, over a new VN map and new
// routes in each round, so the rounds together use every VN. Codecs withhold
// credits and drain slowly, output VCs are starved for a while at random,
// source and sink limits are short, and one link falls and returns in each
// round. The model checks every delivery, and every packet it owes must
// arrive whole or cut by a live timer. Each round then stages one sink stall
// and one source stall on multicast packets, so that every seed cuts
// branches by a timer.
task automatic pipe_stress_timers();
  for (int p = 1; p < NUM_PORTS; p++) begin
    int pick, src, sink;
    pick = $urandom_range(3);
    src = pick == 0 ? 0 : (pick == 1 ? 2 + $urandom_range(4) : 12 + $urandom_range(68));
    sink = $urandom_range(4) < 2 ? 0 : 20 + $urandom_range(130);
    tmo_set(p, src, sink);
  end
  cfg_commit();
endtask

task automatic pipe_stress_starve(input int unsigned events);
  for (int unsigned i = 0; i < events; i++) begin
    int p, v;
    repeat ($urandom_range(300)) @(posedge clk);
    p = 1 + $urandom_range(NUM_PORTS - 2);
    v = $urandom_range(NUM_VCS - 1);
    port_ctl(p).starve[v] = 1'b1;
    repeat (20 + $urandom_range(300)) @(posedge clk);
    port_ctl(p).starve[v] = 1'b0;
  end
endtask

// Stall packets may not use VCs whose VN a random map left out of their
// output ports, because such a packet is spilled at its lookup and never
// opens. A link port and VC are drawn until two other link ports hold the
// VC's VN.
task automatic pipe_stress_pick(input string what, output int src, output int vc,
                                output int first, output int second);
  for (int tries = 0; tries < 200; tries++) begin
    int ports[$];
    src = fault_pick(10'h3FE);
    vc = $urandom_range(NUM_VCS - 1);
    for (int q = 1; q < NUM_PORTS; q++)
      if (q != src && model_out_vc(src, vc, q) >= 0) ports.push_back(q);
    if (ports.size() >= 2) begin
      int i, j;
      i = $urandom_range(ports.size() - 1);
      do j = $urandom_range(ports.size() - 1); while (j == i);
      first = ports[i];
      second = ports[j];
      return;
    end
  end
  sb.error($sformatf("%s: no link port and VC whose VN reaches two other link ports", what));
  src = -1;
endtask

// Only the staged timer may cut, so every other limit is cleared first
task automatic pipe_stress_timers_off();
  for (int p = 1; p < NUM_PORTS; p++) tmo_set(p, 0, 0);
endtask

// Sink stall. The output VC of the sink branch is starved before the packet
// is sent, and the packet is longer than the credits the codec can have
// given, so the branch stops with a word waiting and its sink timer expires.
// The branch must end with one EEP after exactly the words it received
// before the starve was lifted, and the other branch gets the whole packet.
task automatic pipe_stress_sink_stall(input string what);
  grm_port_ctl sink_ctl;
  grm_packet pkt;
  int src, vc, sink, partner, out_vc, limit, cuts, eeps, words;
  bit deleted;
  longint first_words;

  what = {what, ", sink stall"};
  pipe_stress_pick(what, src, vc, sink, partner);
  if (src < 0) return;
  limit = 20 + $urandom_range(130);
  deleted = $urandom_range(1) != 0;
  pipe_stress_timers_off();
  tmo_set(sink, 0, limit);
  cfg_route(FAULT_LA_SINK, (1 << sink) | (1 << partner), MODE_MCAST,
            (deleted ? 1 << sink : 0) | ($urandom_range(1) << partner));
  cfg_commit();

  sink_ctl = port_ctl(sink);
  out_vc = model_out_vc(src, vc, sink);
  cuts = model_cut_count();
  eeps = tmo_eeps[sink][out_vc];
  first_words = sink_ctl.words_on_vc[out_vc];
  sink_ctl.rx_log.delete();
  sink_ctl.log_rx = 1'b1;
  $display("PIPE STRESS %s: <%0d,%0d> to ports %0d and %0d, <%0d,%0d> starved, limit %0d%s", what,
           src, vc, sink, partner, sink, out_vc, limit, deleted ? ", deleted" : "");

  sink_ctl.starve[out_vc] = 1'b1;
  pkt = new_packet(FAULT_LA_SINK, 8 * (sink_ctl.depth[out_vc] + 20) + $urandom_range(7));
  send(src, vc, pkt);
  tmo_wait_sent(src);
  repeat (limit + 200) @(posedge clk);
  words = int'(sink_ctl.words_on_vc[out_vc] - first_words);
  sink_ctl.starve[out_vc] = 1'b0;
  pipe_wait_eep(what, sink, out_vc, eeps, 2000);

  // The VC goes on to the other port alone, because the sink's codec may
  // still withhold credits for longer than the live sink limit.
  send(src, vc, new_packet(partner, 40));
  expect_quiet(what);
  pipe_check_ends(what);
  sink_ctl.log_rx = 1'b0;

  tmo_check_cuts(what, cuts, 1);
  pipe_check_eep_count(what, sink, out_vc, eeps, 1);
  pipe_check_cut(what, sink, out_vc, pkt, deleted, deleted ? words + 1 : words);
endtask

// Source stall. The source sends the first words of a multicast packet and
// stops for longer than its limit, so both branches must end with one EEP.
// The rest of the packet is spilled, and the next packet of the VC is whole.
task automatic pipe_stress_source_stall(input string what);
  grm_packet pkt;
  int src, vc, partner, third, limit, cuts, words, del_mask;
  int ports[2], out_vc[2], eeps[2];

  what = {what, ", source stall"};
  pipe_stress_pick(what, src, vc, partner, third);
  if (src < 0) return;
  limit = 12 + $urandom_range(68);
  words = 2 + $urandom_range(5);
  ports = '{partner, third};
  del_mask = $urandom_range(10'h3FF) & ((1 << partner) | (1 << third));
  pipe_stress_timers_off();
  tmo_set(src, limit, 0);
  cfg_route(FAULT_LA_SOURCE, (1 << partner) | (1 << third), MODE_MCAST, del_mask);
  cfg_commit();

  cuts = model_cut_count();
  foreach (ports[i]) begin
    out_vc[i] = model_out_vc(src, vc, ports[i]);
    eeps[i] = tmo_eeps[ports[i]][out_vc[i]];
  end
  $display("PIPE STRESS %s: <%0d,%0d> to ports %0d and %0d, stops after %0d words, limit %0d",
           what, src, vc, partner, third, words, limit);

  pkt = new_packet(FAULT_LA_SOURCE, 8 * words + 40 + $urandom_range(200));
  send(src, vc, tmo_piece(pkt, 0, words));
  tmo_wait_sent(src);
  foreach (ports[i]) pipe_wait_eep(what, ports[i], out_vc[i], eeps[i], limit + 3000);

  send(src, vc, tmo_piece(pkt, words, pkt.words.size() - words));
  send(src, vc, new_packet(partner, 40));
  expect_quiet(what);
  pipe_check_ends(what);

  tmo_check_cuts(what, cuts, 2);
  foreach (ports[i]) pipe_check_eep_count(what, ports[i], out_vc[i], eeps[i], 1);
endtask

task automatic test_pipe_stress();
  int all_ports;
  int links;

  all_ports = 10'h3FE;
  links = 0;
  for (int round = 0; round < PIPE_STRESS_ROUNDS; round++) begin
    string what;
    what = $sformatf("pipe_stress, round %0d", round);

    sys_map_phase(round);
    fault_routes();
    cfg_commit();
    for (int p = 1; p < NUM_PORTS; p++) begin
      port_ctl(p).loosen_on_down = 1'b1;
      port_ctl(p).withhold_pct = $urandom_range(50);
      port_ctl(p).drain_pct = 30 + $urandom_range(70);
      port_ctl(p).pace = 1'($urandom_range(1));
      codec_restart(p, 2 + $urandom_range(30));
    end
    pipe_stress_timers();

    fork
      fault_traffic(all_ports, all_ports, PIPE_STRESS_PACKETS);
      pipe_stress_starve(10);
      begin
        repeat (200 + $urandom_range(1500)) @(posedge clk);
        fault_link(fault_pick(all_ports));
        links++;
      end
    join
    for (int p = 1; p < NUM_PORTS; p++) port_ctl(p).starve = '{default: 1'b0};
    expect_quiet(what, 400000);
    fault_counters(what);
    $display("PIPE STRESS %s: %0d deliveries checked, %0d branches cut, %0d flushed or optional",
             what, sb.checked, model_cut_count(), model_count(COUNT_FLUSHED));

    pipe_stress_sink_stall(what);
    pipe_stress_source_stall(what);
    fault_counters({what, ", staged stalls"});
    $display("PIPE STRESS %s, staged stalls: %0d branches cut", what, model_cut_count());
  end
  check_all_ports("pipe_stress");
  if (model_cut_count() == 0) sb.error("pipe_stress: no branch was cut by a timer in any round");
  $display("PIPE STRESS %0d rounds, %0d link losses, %0d branches cut, %0d flushed or optional",
           PIPE_STRESS_ROUNDS, links, model_cut_count(), model_count(COUNT_FLUSHED));

  for (int p = 1; p < NUM_PORTS; p++) begin
    tmo_set(p, 0, 0);
    port_ctl(p).loosen_on_down = 1'b0;
    port_ctl(p).withhold_pct = 0;
    port_ctl(p).drain_pct = 100;
    port_ctl(p).pace = 1'b1;
  end
  cfg_commit();
endtask

// ============================================================================
// pipe_cut_pending_down, pipe_cut_pending_disable, pipe_cut_pending_close
// ============================================================================
// <1,6> streams the body of a long unicast packet to port 5, whole or
// deleted, while ports 2 to 4 load the same output port on other VNs, so
// that its grants often wait in the matcher for an output slot. Port 8 waits
// for the same output VC. The cut comes at a swept cycle from the packet's
// first word: the link of port 5 falls, or PORT_CTRL disables port 5 at a
// commit, or the sink timer of the output VC expires as a single credit
// arrives. The model checks order and content on every output, and every
// packet must arrive whole or end with EEP where the cut allows it.
localparam int PIPE_LA_PEND      = 148;
localparam int PIPE_PEND_SRC     = 1;
localparam int PIPE_PEND_VC      = 6;
localparam int PIPE_PEND_SINK    = 5;
localparam int PIPE_PEND_RIVAL   = 8;
localparam int PIPE_PEND_TRIES   = 150;
localparam int PIPE_PEND_LIMIT   = 60;
localparam int PIPE_PEND_SPREAD  = 15;

typedef enum int {
  PIPE_CUT_DOWN,
  PIPE_CUT_DISABLE,
  PIPE_CUT_CLOSE
} pipe_cut_e;

// Long packets to port 5 on VCs 0 to 2 of ports 2 to 4, which the VN map
// gives output VCs of their own
task automatic pipe_pend_load();
  for (int p = 2; p <= 4; p++) send(p, p - 2, new_packet(PIPE_PEND_SINK, 400 + $urandom_range(400)));
endtask

// The VC of the rival port that shares the stream's output VC, or -1
function automatic int pipe_pend_rival_vc(input int out_vc);
  for (int v = 0; v < NUM_VCS; v++)
    if (model_out_vc(PIPE_PEND_RIVAL, v, PIPE_PEND_SINK) == out_vc) return v;
  return -1;
endfunction

task automatic pipe_pend_down(input pipe_cut_e kind);
  model_set_uncertain(PIPE_PEND_SINK, 1);
  if (kind == PIPE_CUT_DOWN) begin
    port_ctl_h[PIPE_PEND_SINK].link_req = 1'b0;
    repeat (30) @(posedge clk);
    port_ctl_h[PIPE_PEND_SINK].link_req = 1'b1;
  end else begin
    tmo_port_enable(PIPE_PEND_SINK, 1'b0);
    cfg_commit();
    repeat (30) @(posedge clk);
    tmo_port_enable(PIPE_PEND_SINK, 1'b1);
    cfg_commit();
  end
  wait_port_up(PIPE_PEND_SINK, 5000);
  model_set_uncertain(PIPE_PEND_SINK, 0);
endtask

// One attempt of the port going down, offset cycles after the stream's first
// word came in
task automatic pipe_pend_port(input pipe_cut_e kind, input int attempt, inout int closed);
  grm_packet stream;
  int out_vc, rival_vc;
  string what;

  what = $sformatf("%s, attempt %0d, %0d cycles after the first word",
                   kind == PIPE_CUT_DOWN ? "pipe_cut_pending_down" : "pipe_cut_pending_disable",
                   attempt, attempt);
  out_vc = model_out_vc(PIPE_PEND_SRC, PIPE_PEND_VC, PIPE_PEND_SINK);
  rival_vc = pipe_pend_rival_vc(out_vc);
  pipe_log(1 << PIPE_PEND_SINK, 1'b1);

  stream = new_packet(attempt % 2 == 0 ? PIPE_PEND_SINK : PIPE_LA_PEND, 900 + $urandom_range(300));
  pipe_pend_load();
  send(PIPE_PEND_SRC, PIPE_PEND_VC, stream);
  if (rival_vc >= 0) send(PIPE_PEND_RIVAL, rival_vc, new_packet(PIPE_PEND_SINK, 60));
  for (int c = 0; c < 2000 && stream.first_cycle < 0; c++) @(posedge clk);
  while (longint'(tb_cycle) < stream.first_cycle + attempt) @(posedge clk);
  pipe_pend_down(kind);
  wait_quiet(30000);

  // every path to the port again, the stream's VC first
  send(PIPE_PEND_SRC, PIPE_PEND_VC, new_packet(PIPE_PEND_SINK, 70));
  if (rival_vc >= 0) send(PIPE_PEND_RIVAL, rival_vc, new_packet(PIPE_LA_PEND, 45));
  pipe_pend_load();
  expect_quiet(what);
  pipe_check_ends(what);
  if (find_received(port_ctl(PIPE_PEND_SINK), stream, attempt % 2 == 0) == null) closed++;
  pipe_log(1 << PIPE_PEND_SINK, 1'b0);
endtask

// One attempt of a sink close. The output VC is starved once the stream
// holds it, the stream stops when its credits run out, and a single credit
// arrives offset cycles from the limit after the last word left. The codec
// then returns credits 16 cycles later, long before a restarted timer could
// expire. The branch therefore either arrives whole or is closed after
// exactly the words sent before the stop, and a grant that meets the close
// adds no word to it.
task automatic pipe_pend_close(input int attempt, inout int whole, inout int cut);
  grm_port_ctl sink_ctl;
  grm_packet stream;
  int out_vc, rival_vc, cuts, offset, words, heads;
  bit deleted;
  longint first_words, stop, seen;
  string what;

  offset = attempt % (2 * PIPE_PEND_SPREAD) - PIPE_PEND_SPREAD;
  deleted = (attempt / (2 * PIPE_PEND_SPREAD)) % 2 != 0;
  what = $sformatf("pipe_cut_pending_close, attempt %0d, credit %0d cycles from the limit%s",
                   attempt, offset, deleted ? ", deleted" : "");
  sink_ctl = port_ctl(PIPE_PEND_SINK);
  out_vc = model_out_vc(PIPE_PEND_SRC, PIPE_PEND_VC, PIPE_PEND_SINK);
  rival_vc = pipe_pend_rival_vc(out_vc);
  cuts = model_cut_count();
  heads = tmo_heads[PIPE_PEND_SINK][out_vc];
  first_words = sink_ctl.words_on_vc[out_vc];
  sink_ctl.rx_log.delete();
  sink_ctl.log_rx = 1'b1;

  stream = new_packet(deleted ? PIPE_PEND_SINK : PIPE_LA_PEND, 700 + $urandom_range(300));
  pipe_pend_load();
  send(PIPE_PEND_SRC, PIPE_PEND_VC, stream);
  for (int c = 0; c < 3000 && tmo_heads[PIPE_PEND_SINK][out_vc] == heads; c++) @(posedge clk);
  @(negedge clk);
  sink_ctl.starve[out_vc] = 1'b1;
  if (rival_vc >= 0) send(PIPE_PEND_RIVAL, rival_vc, new_packet(PIPE_PEND_SINK, 60));

  // the stream stops when the credits held run out
  seen = sink_ctl.words_on_vc[out_vc];
  stop = longint'(tb_cycle);
  while (longint'(tb_cycle) < stop + 12) begin
    @(posedge clk);
    if (sink_ctl.words_on_vc[out_vc] != seen) begin
      seen = sink_ctl.words_on_vc[out_vc];
      stop = longint'(tb_cycle);
    end
  end
  words = int'(seen - first_words);
  stop = tmo_data_cycle[PIPE_PEND_SINK][out_vc];

  // one credit at the offset, by a window of one clock edge
  while (longint'(tb_cycle) < stop + PIPE_PEND_LIMIT + offset) @(posedge clk);
  @(negedge clk);
  sink_ctl.starve[out_vc] = 1'b0;
  @(negedge clk);
  sink_ctl.starve[out_vc] = 1'b1;
  repeat (16) @(posedge clk);
  @(negedge clk);
  sink_ctl.starve[out_vc] = 1'b0;
  expect_quiet(what);
  pipe_check_ends(what);

  cuts = model_cut_count() - cuts;
  if (cuts > 1) sb.error($sformatf("%s: %0d branches cut, expected at most one", what, cuts));
  if (cuts == 0) whole++;
  else begin
    cut++;
    pipe_check_cut(what, PIPE_PEND_SINK, out_vc, stream, deleted, deleted ? words + 1 : words);
  end
  sink_ctl.log_rx = 1'b0;
endtask

task automatic pipe_cut_pending(input pipe_cut_e kind);
  int closed, whole, cut;

  cfg_route(PIPE_LA_PEND, 1 << PIPE_PEND_SINK, MODE_SINGLE, 0);
  cfg_commit();
  for (int p = 1; p < NUM_PORTS; p++) port_ctl(p).pace = 1'b0;
  closed = 0;
  whole = 0;
  cut = 0;

  if (kind == PIPE_CUT_CLOSE) begin
    tmo_set(PIPE_PEND_SINK, 0, PIPE_PEND_LIMIT);
    cfg_commit();
    for (int attempt = 0; attempt < PIPE_PEND_TRIES; attempt++)
      pipe_pend_close(attempt, whole, cut);
    if (whole == 0 || cut == 0)
      sb.error($sformatf("pipe_cut_pending_close: %0d attempts whole and %0d cut, expected both",
                         whole, cut));
    $display("PIPE CUT PENDING close: %0d attempts whole, %0d cut", whole, cut);
    tmo_set(PIPE_PEND_SINK, 0, 0);
    cfg_commit();
    tmo_check_spills("pipe_cut_pending_close");
  end else begin
    for (int p = 1; p < NUM_PORTS; p++) port_ctl(p).loosen_on_down = 1'b1;
    for (int attempt = 0; attempt < PIPE_PEND_TRIES; attempt++)
      pipe_pend_port(kind, attempt, closed);
    if (closed == 0)
      sb.error($sformatf("%s: the stream was never cut",
                         kind == PIPE_CUT_DOWN ? "pipe_cut_pending_down" : "pipe_cut_pending_disable"));
    $display("PIPE CUT PENDING %s: %0d of %0d streams cut",
             kind == PIPE_CUT_DOWN ? "down" : "disable", closed, PIPE_PEND_TRIES);
    for (int p = 1; p < NUM_PORTS; p++) port_ctl(p).loosen_on_down = 1'b0;
  end
  fault_counters(kind == PIPE_CUT_DOWN ? "pipe_cut_pending_down" :
                 (kind == PIPE_CUT_DISABLE ? "pipe_cut_pending_disable" : "pipe_cut_pending_close"));
  set_pacing(1'b1);
endtask

// ============================================================================
// pipe_cut_alternate
// ============================================================================
// <1,4> sends short whole packets alternately to ports 5 and 6, so that its
// grants in flight often switch output between packets. A rival packet from
// port 2 owns another output VC of port 5 and is starved there, and its sink
// timer closes it at a swept phase of the stream. The close kills the
// stream's grants in flight to port 5 and must leave the grants to port 6
// behind them unsent. Every stream packet must arrive whole and in order,
// and the rival's branch is the only one cut.
localparam int PIPE_LA_ALT_CUT  = 149;
localparam int PIPE_LA_ALT_ON   = 151;
localparam int PIPE_ALT_SRC     = 1;
localparam int PIPE_ALT_VC      = 4;
localparam int PIPE_ALT_RIVAL   = 2;
localparam int PIPE_ALT_CUT     = 5;
localparam int PIPE_ALT_ON      = 6;
localparam int PIPE_ALT_LIMIT   = 40;
localparam int PIPE_ALT_TRIES   = 24;
localparam int PIPE_ALT_PACKETS = 80;

task automatic pipe_alt_attempt(input int offset, input int rival_vc, input int rival_out_vc);
  grm_port_ctl sink_ctl;
  int heads, cuts;
  string what;

  what = $sformatf("pipe_cut_alternate, stream %0d cycles after the rival's head", offset);
  sink_ctl = port_ctl(PIPE_ALT_CUT);
  heads = tmo_heads[PIPE_ALT_CUT][rival_out_vc];
  cuts = model_cut_count();

  // rival owns its output VC, then gets no credit
  send(PIPE_ALT_RIVAL, rival_vc, new_packet(PIPE_LA_ALT_CUT, 600));
  for (int c = 0; c < 3000 && tmo_heads[PIPE_ALT_CUT][rival_out_vc] == heads; c++)
    @(posedge clk);
  @(negedge clk);
  sink_ctl.starve[rival_out_vc] = 1'b1;

  // stream flows across the close
  repeat (offset) @(posedge clk);
  for (int i = 0; i < PIPE_ALT_PACKETS; i++)
    send(PIPE_ALT_SRC, PIPE_ALT_VC,
         new_packet(i % 2 == 0 ? PIPE_LA_ALT_CUT : PIPE_LA_ALT_ON, pipe_short_size()));
  repeat (3 * PIPE_ALT_PACKETS + 2 * PIPE_ALT_LIMIT) @(posedge clk);

  @(negedge clk);
  sink_ctl.starve[rival_out_vc] = 1'b0;
  expect_quiet(what);
  pipe_check_ends(what);
  cuts = model_cut_count() - cuts;
  if (cuts != 1)
    sb.error($sformatf("%s: %0d branches cut, expected the rival's alone", what, cuts));
endtask

task automatic test_pipe_cut_alternate();
  int out_vc, rival_vc, rival_out_vc;

  cfg_route(PIPE_LA_ALT_CUT, 1 << PIPE_ALT_CUT, MODE_SINGLE, 0);
  cfg_route(PIPE_LA_ALT_ON, 1 << PIPE_ALT_ON, MODE_SINGLE, 0);
  tmo_set(PIPE_ALT_CUT, 0, PIPE_ALT_LIMIT);
  cfg_commit();
  for (int p = 1; p < NUM_PORTS; p++) port_ctl(p).pace = 1'b0;

  // a rival VC on another output VC of the cut port
  out_vc = model_out_vc(PIPE_ALT_SRC, PIPE_ALT_VC, PIPE_ALT_CUT);
  rival_vc = -1;
  for (int v = NUM_VCS - 1; v >= 0; v--)
    if (model_out_vc(PIPE_ALT_RIVAL, v, PIPE_ALT_CUT) != out_vc) rival_vc = v;
  if (rival_vc < 0) begin
    sb.error("pipe_cut_alternate: no VC of port 2 takes another output VC of port 5");
    return;
  end
  rival_out_vc = model_out_vc(PIPE_ALT_RIVAL, rival_vc, PIPE_ALT_CUT);

  for (int offset = 0; offset < PIPE_ALT_TRIES; offset++)
    pipe_alt_attempt(offset, rival_vc, rival_out_vc);

  tmo_set(PIPE_ALT_CUT, 0, 0);
  cfg_commit();
  tmo_check_spills("pipe_cut_alternate");
  fault_counters("pipe_cut_alternate");
  set_pacing(1'b1);
endtask

// ============================================================================
// pipe_source_late_branch
// ============================================================================
// A multicast from <1,2> to ports 5 and 6 stops after four words. Port 5
// takes all four, while the codec of port 6 holds back the credit of the
// fourth and gives it, with one more for the EEP, a swept number of cycles
// after the fourth word left on port 5. The run condition holds from that
// word on, whatever the late branch waits for, so both EEPs must be on the
// pins within the limit plus 16 cycles of it.
localparam int PIPE_LA_LATE    = 152;
localparam int PIPE_LATE_SRC   = 1;
localparam int PIPE_LATE_VC    = 2;
localparam int PIPE_LATE_EARLY = 5;
localparam int PIPE_LATE_LATE  = 6;
localparam int PIPE_LATE_LIMIT = 40;
localparam int PIPE_LATE_WORDS = 4;

task automatic pipe_late_round(input int delay, input string what);
  grm_port_ctl early_ctl, late_ctl;
  grm_packet pkt;
  int early_vc, late_vc, cuts, early_eeps, late_eeps, rx_before;
  longint last_out, credit;

  early_ctl = port_ctl(PIPE_LATE_EARLY);
  late_ctl = port_ctl(PIPE_LATE_LATE);
  early_vc = model_out_vc(PIPE_LATE_SRC, PIPE_LATE_VC, PIPE_LATE_EARLY);
  late_vc = model_out_vc(PIPE_LATE_SRC, PIPE_LATE_VC, PIPE_LATE_LATE);
  tmo_clog(PIPE_LATE_LATE, PIPE_LATE_WORDS - 1);
  early_ctl.rx_log.delete();
  early_ctl.log_rx = 1'b1;
  late_ctl.rx_log.delete();
  late_ctl.log_rx = 1'b1;
  cuts = model_cut_count();
  early_eeps = tmo_eeps[PIPE_LATE_EARLY][early_vc];
  late_eeps = tmo_eeps[PIPE_LATE_LATE][late_vc];
  pipe_tx_watch[PIPE_LATE_EARLY][early_vc] = pipe_tx_count[PIPE_LATE_EARLY][early_vc] +
                                             PIPE_LATE_WORDS;
  pipe_tx_seen[PIPE_LATE_EARLY][early_vc] = -1;

  // four words, then nothing until the release
  pkt = new_packet(PIPE_LA_LATE, 8 * 12 - 3);
  send(PIPE_LATE_SRC, PIPE_LATE_VC, tmo_piece(pkt, 0, PIPE_LATE_WORDS));
  for (int c = 0; c < 2000 && pipe_tx_seen[PIPE_LATE_EARLY][early_vc] < 0; c++) @(negedge clk);
  last_out = pipe_tx_seen[PIPE_LATE_EARLY][early_vc];
  if (last_out < 0) begin
    sb.error($sformatf("%s: the fourth word never left on port %0d", what, PIPE_LATE_EARLY));
    return;
  end

  // the late credits, sampled delay cycles after the early word
  while (longint'(tb_cycle) + 1 < last_out + delay) @(negedge clk);
  late_ctl.depth[late_vc] = late_ctl.depth[late_vc] + 2;
  credit = longint'(tb_cycle) + 1;

  repeat (PIPE_LATE_LIMIT + 3 * TMO_BOUND) @(posedge clk);
  if (tmo_eeps[PIPE_LATE_EARLY][early_vc] == early_eeps)
    sb.error($sformatf("%s: no EEP on <%0d,%0d> %0d cycles after the last word", what,
                       PIPE_LATE_EARLY, early_vc, PIPE_LATE_LIMIT + 3 * TMO_BOUND));
  else if (tmo_eep_cycle[PIPE_LATE_EARLY][early_vc] - last_out >
           longint'(PIPE_LATE_LIMIT + TMO_BOUND))
    sb.error($sformatf("%s: EEP on <%0d,%0d> %0d cycles after the last word, bound %0d", what,
                       PIPE_LATE_EARLY, early_vc,
                       tmo_eep_cycle[PIPE_LATE_EARLY][early_vc] - last_out,
                       PIPE_LATE_LIMIT + TMO_BOUND));
  if (tmo_eeps[PIPE_LATE_LATE][late_vc] != late_eeps &&
      tmo_eep_cycle[PIPE_LATE_LATE][late_vc] - last_out > longint'(PIPE_LATE_LIMIT + TMO_BOUND))
    sb.error($sformatf("%s: EEP on <%0d,%0d> %0d cycles after the last word, bound %0d", what,
                       PIPE_LATE_LATE, late_vc,
                       tmo_eep_cycle[PIPE_LATE_LATE][late_vc] - last_out,
                       PIPE_LATE_LIMIT + TMO_BOUND));
  $display("%s: credit %0d cycles after the last word, EEPs %0d and %0d cycles after it", what,
           credit - last_out, tmo_eep_cycle[PIPE_LATE_EARLY][early_vc] - last_out,
           tmo_eep_cycle[PIPE_LATE_LATE][late_vc] - last_out);

  // the rest is spilled, and the next packet must pass whole
  tmo_unclog(PIPE_LATE_LATE);
  send(PIPE_LATE_SRC, PIPE_LATE_VC, tmo_piece(pkt, PIPE_LATE_WORDS,
                                              pkt.words.size() - PIPE_LATE_WORDS));
  send(PIPE_LATE_SRC, PIPE_LATE_VC, new_packet(PIPE_LA_LATE, 37));
  expect_quiet(what);
  early_ctl.log_rx = 1'b0;
  late_ctl.log_rx = 1'b0;
  pipe_check_ends(what);

  tmo_check_cuts(what, cuts, 2);
  pipe_check_eep_count(what, PIPE_LATE_EARLY, early_vc, early_eeps, 1);
  pipe_check_eep_count(what, PIPE_LATE_LATE, late_vc, late_eeps, 1);
  pipe_check_cut(what, PIPE_LATE_EARLY, early_vc, pkt, 1'b0, PIPE_LATE_WORDS);
endtask

task automatic test_pipe_source_late_branch();
  cfg_route(PIPE_LA_LATE, (1 << PIPE_LATE_EARLY) | (1 << PIPE_LATE_LATE), MODE_MCAST, 0);
  tmo_set(PIPE_LATE_SRC, PIPE_LATE_LIMIT, 0);
  cfg_commit();
  port_ctl_h[PIPE_LATE_SRC].pace = 1'b0;

  for (int delay = 0; delay <= PIPE_LATE_LIMIT; delay += 4)
    pipe_late_round(delay, $sformatf("pipe_source_late_branch, late credit after %0d cycles",
                                     delay));

  tmo_set(PIPE_LATE_SRC, 0, 0);
  cfg_commit();
  port_ctl_h[PIPE_LATE_SRC].pace = 1'b1;
  codec_restart(PIPE_LATE_LATE, 32);
  tmo_check_spills("pipe_source_late_branch");
  fault_counters("pipe_source_late_branch");
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_pipe_dv_test(input string name, output bit handled);
  handled = 1'b1;
  case (name)
    "pipe_abort_inflight":      test_pipe_abort_inflight();
    "pipe_down_inflight":       test_pipe_down_inflight();
    "pipe_source_run":          test_pipe_source_run();
    "pipe_stress":              test_pipe_stress();
    "pipe_cut_pending_down":    pipe_cut_pending(PIPE_CUT_DOWN);
    "pipe_cut_pending_disable": pipe_cut_pending(PIPE_CUT_DISABLE);
    "pipe_cut_pending_close":   pipe_cut_pending(PIPE_CUT_CLOSE);
    "pipe_cut_alternate":       test_pipe_cut_alternate();
    "pipe_source_late_branch":  test_pipe_source_late_branch();
    default:                    handled = 1'b0;
  endcase
endtask
