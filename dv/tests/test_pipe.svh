// ============================================================================
// test_pipe.svh : matcher pipeline tests at the top level
// ============================================================================

// Included in grm_tb_top.

localparam int PIPE_LA_WHOLE   = 140;
localparam int PIPE_LA_DELETED = 141;
localparam int PIPE_LA_BUSY    = 142;

// ============================================================================
// Receive pin monitor
// ============================================================================
// Largest gap, in cycles, between two words of one input VC on the receive
// pins since the last pipe_gap_clear
longint pipe_rx_last [NUM_PORTS][NUM_VCS];
longint pipe_rx_gap  [NUM_PORTS][NUM_VCS];

always @(posedge clk) begin
  for (int p = 1; p < NUM_PORTS; p++)
    if (rx_valid[p] === 1'b1 && link_up[p] === 1'b1 && port_ready[p] === 1'b1) begin
      int v;
      v = int'(rx_vc[p]);
      if (pipe_rx_last[p][v] >= 0 && longint'(tb_cycle) - pipe_rx_last[p][v] > pipe_rx_gap[p][v])
        pipe_rx_gap[p][v] = longint'(tb_cycle) - pipe_rx_last[p][v];
      pipe_rx_last[p][v] = longint'(tb_cycle);
    end
end

function automatic void pipe_gap_clear(input int port, input int vc);
  pipe_rx_last[port][vc] = -1;
  pipe_rx_gap[port][vc] = 0;
endfunction

// ============================================================================
// Transmit pin monitor
// ============================================================================
// Output VCs whose last word on the transmit pins was not an end word. The
// codec discards a partial packet when its port goes down, and so does this
// record. A word sent on a branch after its close is left here as an open
// packet when nothing follows it on that output VC.
bit pipe_tx_open [NUM_PORTS][NUM_VCS];

always @(posedge clk) begin
  for (int p = 1; p < NUM_PORTS; p++)
    if (link_up[p] !== 1'b1 || port_ready[p] !== 1'b1) begin
      for (int v = 0; v < NUM_VCS; v++) pipe_tx_open[p][v] = 1'b0;
    end else if (tx_valid[p] === 1'b1) begin
      pipe_tx_open[p][int'(tx_vc[p])] = tx_flag[p] == '0;
    end
end

function automatic void pipe_check_ends(input string what);
  for (int p = 1; p < NUM_PORTS; p++)
    for (int v = 0; v < NUM_VCS; v++)
      if (pipe_tx_open[p][v])
        sb.error($sformatf("%s: a packet on <%0d,%0d> was left without its end word", what, p, v));
endfunction

// ============================================================================
// Helpers
// ============================================================================
// Sizes of one, two and three input words, by their end-marker position
function automatic int pipe_short_size();
  int words;
  words = 1 + $urandom_range(2);
  return words == 1 ? 1 + $urandom_range(6) : 8 * (words - 1) + $urandom_range(7);
endfunction

// Long whole packets on VCs 1 to 7 of one input to one output
task automatic pipe_busy(input int port, input int address, input int packets,
                         input int unsigned nbytes = 160);
  for (int i = 0; i < packets; i++)
    for (int v = 1; v < NUM_VCS; v++) send(port, v, new_packet(address, nbytes + 8 * v));
endtask

// The words of a packet one at a time, each about gap cycles after the last
task automatic pipe_send_spaced(input int port, input int vc, input grm_packet pkt,
                                input int unsigned gap);
  for (int unsigned w = 0; w < pkt.words.size(); w++) begin
    longint sent;
    sent = port_ctl(port).words_sent;
    send(port, vc, tmo_piece(pkt, w, 1));
    for (int c = 0; c < 1000 && port_ctl(port).words_sent == sent; c++) @(posedge clk);
    if (w + 1 < pkt.words.size()) repeat (gap - 1) @(posedge clk);
  end
endtask

function automatic void pipe_check_eeps(input string what, input int port, input int vc,
                                        input int eeps_before, input int cuts_before);
  int eeps, cuts;
  eeps = tmo_eeps[port][vc] - eeps_before;
  cuts = model_cut_count() - cuts_before;
  if (eeps != cuts)
    sb.error($sformatf("%s: %0d EEPs on <%0d,%0d> for %0d cut packets", what, eeps, port, vc,
                       cuts));
endfunction

// ============================================================================
// pipe_short_contention
// ============================================================================
// One VC of back-to-back one, two and three-word packets, whole and deleted,
// to port 4. Port 2 keeps the port busy on the other VNs, and port 3 wants
// the same output VC. The model checks order and content on every packet,
// and an interleave shows as a content mismatch.
task automatic test_pipe_short_contention();
  localparam int SINK = 4;

  cfg_route(PIPE_LA_WHOLE, 1 << SINK, MODE_SINGLE, 0);
  cfg_route(PIPE_LA_DELETED, 1 << SINK, MODE_SINGLE, 1 << SINK);
  cfg_commit();
  port_ctl(1).pace = 1'b0;
  port_ctl(3).pace = 1'b0;

  for (int pass = 0; pass < 2; pass++) begin
    port_ctl_h[SINK].withhold_pct = pass * 30;
    pipe_busy(2, PIPE_LA_WHOLE, 4);
    for (int i = 0; i < 150; i++) begin
      send(1, 0, new_packet($urandom_range(1) != 0 ? PIPE_LA_DELETED : PIPE_LA_WHOLE,
                            pipe_short_size()));
      if (i % 3 == 0)
        send(3, 0, new_packet($urandom_range(1) != 0 ? PIPE_LA_DELETED : PIPE_LA_WHOLE,
                              pipe_short_size()));
    end
    expect_quiet($sformatf("pipe_short_contention, pass %0d", pass), 100000);
  end
  port_ctl_h[SINK].withhold_pct = 0;
  set_pacing(1'b1);
endtask

// ============================================================================
// pipe_deleted_straight
// ============================================================================
// Deleted packets of every end-marker position from one input VC pass
// straight between each other on output VC 0 of port 5, mixed with whole
// packets of the same VC, while port 2 keeps the port busy on other VNs.
task automatic test_pipe_deleted_straight();
  localparam int SINK = 5;
  int sizes[$];

  cfg_route(PIPE_LA_WHOLE, 1 << SINK, MODE_SINGLE, 0);
  cfg_commit();
  port_ctl(1).pace = 1'b0;

  for (int pass = 0; pass < 4; pass++) begin
    sizes.delete();
    for (int nbytes = 1; nbytes <= 24; nbytes++) sizes.push_back(nbytes);
    if (pass == 1) sizes.reverse();
    if (pass >= 2) sizes.shuffle();
    port_ctl_h[SINK].withhold_pct = pass == 3 ? 40 : 0;
    pipe_busy(2, PIPE_LA_WHOLE, 2);
    foreach (sizes[i]) begin
      send(1, 0, new_packet(SINK, sizes[i]));
      send(1, 0, new_packet(SINK, sizes[(i + 5) % sizes.size()]));
      if (pass >= 2 && i % 4 == 3) send(1, 0, new_packet(PIPE_LA_WHOLE, sizes[i]));
    end
    expect_quiet($sformatf("pipe_deleted_straight, pass %0d", pass), 100000);
  end
  port_ctl_h[SINK].withhold_pct = 0;
  set_pacing(1'b1);
endtask

// ============================================================================
// pipe_deleted_heads
// ============================================================================
// Path-addressed and deleting logical packets from three inputs to port 7,
// which port 8 keeps busy with whole packets. Every deleted head takes a
// slot of the port, so a lost head or a lost word of the busy input shows
// in the model.
task automatic test_pipe_deleted_heads();
  localparam int SINK = 7;

  cfg_route(PIPE_LA_WHOLE, 1 << SINK, MODE_SINGLE, 0);
  cfg_route(PIPE_LA_DELETED, 1 << SINK, MODE_SINGLE, 1 << SINK);
  cfg_route(PIPE_LA_BUSY, (1 << SINK) | (1 << 9), MODE_MCAST, 1 << SINK);
  cfg_commit();

  for (int pass = 0; pass < 2; pass++) begin
    port_ctl_h[SINK].withhold_pct = pass * 35;
    pipe_busy(8, PIPE_LA_WHOLE, 3, 120);
    for (int i = 0; i < 60; i++)
      for (int p = 1; p <= 3; p++) begin
        int pick, address;
        pick = $urandom_range(9);
        address = pick < 5 ? SINK : (pick < 9 ? PIPE_LA_DELETED : PIPE_LA_BUSY);
        send(p, (p + i) % NUM_VCS, new_packet(address, 1 + $urandom_range(40)));
      end
    expect_quiet($sformatf("pipe_deleted_heads, pass %0d", pass), 100000);
  end
  port_ctl_h[SINK].withhold_pct = 0;
endtask

// ============================================================================
// pipe_stall_rate
// ============================================================================
// Inputs 1 to 3 fill port 7 on VNs 1 to 7 from one schedule per phase. In
// the stalled phase a packet on VN 0 finds no credit, its sink timer closes
// the branch, and the owed EEP waits for the credits that the codec holds
// back to the end of the window. Words of the other VNs in the window are
// compared between the phases.
localparam int unsigned PIPE_STALL_LIMIT  = 200;
localparam int unsigned PIPE_STALL_WARMUP = 300;
localparam int unsigned PIPE_STALL_WINDOW = 1500;

task automatic pipe_stall_phase(input int unsigned seed, input bit stall,
                                output longint words);
  localparam int SINK = 7;
  longint start[NUM_VCS];
  int eeps, cuts;
  grm_packet pkt;

  process::self().srandom(seed);
  port_ctl_h[SINK].starve[0] = stall;
  codec_restart(SINK, 32);
  eeps = tmo_eeps[SINK][0];
  cuts = model_cut_count();

  for (int i = 0; i < 4; i++)
    for (int p = 1; p <= 3; p++)
      for (int v = 1; v < NUM_VCS; v++) send(p, v, new_packet(SINK, 200 + $urandom_range(200)));
  repeat (PIPE_STALL_WARMUP) @(posedge clk);

  foreach (start[v]) start[v] = port_ctl(SINK).words_on_vc[v];
  if (stall) begin
    pkt = new_packet(PIPE_LA_WHOLE, 40);
    send(1, 0, pkt);
  end
  repeat (PIPE_STALL_WINDOW) @(posedge clk);
  words = 0;
  for (int v = 1; v < NUM_VCS; v++) words += port_ctl(SINK).words_on_vc[v] - start[v];

  if (stall) begin
    if (tmo_eeps[SINK][0] != eeps)
      sb.error("pipe_stall_rate: EEP on <7,0> before the codec returned a credit");
    if (port_ctl(SINK).words_on_vc[0] != start[0])
      sb.error("pipe_stall_rate: word on <7,0> before the codec returned a credit");
    port_ctl_h[SINK].starve[0] = 1'b0;
  end
  expect_quiet(stall ? "pipe_stall_rate, stalled phase" : "pipe_stall_rate, free phase", 100000);
  if (stall) begin
    if (tmo_eeps[SINK][0] - eeps != 1)
      sb.error($sformatf("pipe_stall_rate: %0d EEPs on <7,0>, expected 1",
                         tmo_eeps[SINK][0] - eeps));
    tmo_check_cuts("pipe_stall_rate", cuts, 1);
  end
endtask

task automatic test_pipe_stall_rate();
  longint free_words, stalled_words;
  int unsigned seed;
  real ratio;

  cfg_route(PIPE_LA_WHOLE, 1 << 7, MODE_SINGLE, 0);
  tmo_set(7, 0, PIPE_STALL_LIMIT);
  cfg_commit();
  set_pacing(1'b0);
  seed = $urandom;

  pipe_stall_phase(seed, 1'b0, free_words);
  pipe_stall_phase(seed, 1'b1, stalled_words);
  ratio = real'(stalled_words) / real'(free_words);
  $display("PIPE STALL RATE: VNs 1 to 7 on port 7 carry %0d words free and %0d words with VN 0 closed and waiting for credit, %0.2f %% (%0d cycles)",
           free_words, stalled_words, 100.0 * ratio, PIPE_STALL_WINDOW);
  if (free_words < longint'(PIPE_STALL_WINDOW) * 8 / 10)
    sb.error($sformatf("pipe_stall_rate: port 7 carried only %0d words in %0d cycles, not busy",
                       free_words, PIPE_STALL_WINDOW));
  if (ratio < 0.99)
    sb.error($sformatf("pipe_stall_rate: other VNs fall to %0.2f %% of their rate during the stall",
                       100.0 * ratio));
  tmo_set(7, 0, 0);
  cfg_commit();
  set_pacing(1'b1);
  tmo_check_spills("pipe_stall_rate");
endtask

// ============================================================================
// pipe_credit_stream
// ============================================================================
// Address-only and one-word packets, deleted on port 8, from two inputs on
// one VN, through a codec that holds two credits and then one per VC. A
// wrong charge on any of them leaks a credit, and the stream stops. Only
// port 1 sends address-only packets, because their empty deliveries carry
// no tag to tell the inputs apart.
task automatic test_pipe_credit_stream();
  localparam int SINK = 8;

  cfg_route(PIPE_LA_DELETED, 1 << SINK, MODE_SINGLE, 1 << SINK);
  cfg_commit();
  port_ctl(1).pace = 1'b0;
  port_ctl(2).pace = 1'b0;

  for (int depth = 2; depth >= 1; depth--) begin
    codec_restart(SINK, depth);
    for (int i = 0; i < 200; i++) begin
      send(1, 3, new_packet(i % 2 == 0 ? SINK : PIPE_LA_DELETED, i % 3 == 0 ? 1 : 1 + $urandom_range(6)));
      send(2, 3, new_packet(SINK, 2 + $urandom_range(5)));
    end
    expect_quiet($sformatf("pipe_credit_stream, %0d credits", depth), 100000);

    // the output VC still has its credits after the stream
    send(4, 3, new_packet(SINK, 40));
    expect_quiet($sformatf("pipe_credit_stream, %0d credits, after the stream", depth));
  end
  codec_restart(SINK, 32);
  set_pacing(1'b1);
endtask

// ============================================================================
// pipe_inflight_cut
// ============================================================================
// Sink close: the codec of port 6 holds five credits, and the sixth arrives
// at an offset from the sink limit, so that the grant of the waiting word
// and the close meet. A packet from port 2 waits for the same output VC.
task automatic pipe_sink_sweep();
  localparam int SRC   = 1;
  localparam int VC    = 5;
  localparam int HELD  = 6;
  localparam int LIMIT = 64;
  localparam int HELD_WORDS = 5;
  grm_port_ctl held_ctl;
  int out_vc, whole, cut;

  held_ctl = port_ctl(HELD);
  cfg_route(PIPE_LA_WHOLE, 1 << HELD, MODE_SINGLE, 0);
  tmo_set(HELD, 0, LIMIT);
  cfg_commit();
  out_vc = model_out_vc(SRC, VC, HELD);
  whole = 0;
  cut = 0;

  for (int offset = -12; offset <= 12; offset++) begin
    grm_packet pkt, next;
    int cuts, eeps;
    longint words, stall_start;
    string what;

    what = $sformatf("pipe_inflight_cut, credit %0d cycles from the sink limit", offset);
    tmo_clog(HELD, HELD_WORDS);
    held_ctl.rx_log.delete();
    held_ctl.log_rx = 1'b1;
    cuts = model_cut_count();
    eeps = tmo_eeps[HELD][out_vc];
    words = held_ctl.words_on_vc[out_vc];

    pkt = new_packet(PIPE_LA_WHOLE, 80);
    next = new_packet(offset % 2 == 0 ? HELD : PIPE_LA_WHOLE, 20);
    send(SRC, VC, pkt);
    for (int c = 0; c < 2000 && held_ctl.words_on_vc[out_vc] - words < HELD_WORDS; c++)
      @(posedge clk);
    send(2, VC, next);
    stall_start = longint'(tb_cycle);
    while (longint'(tb_cycle) < stall_start + LIMIT + offset) @(posedge clk);
    held_ctl.depth[out_vc] = held_ctl.depth[out_vc] + 1;
    repeat (16) @(posedge clk);
    tmo_unclog(HELD);
    expect_quiet(what);
    pipe_check_ends(what);

    cuts = model_cut_count() - cuts;
    if (cuts > 1) sb.error($sformatf("%s: %0d packets cut, expected at most one", what, cuts));
    pipe_check_eeps(what, HELD, out_vc, eeps, model_cut_count() - cuts);
    if (find_received(held_ctl, next, offset % 2 == 0) == null)
      sb.error($sformatf("%s: the waiting packet from port 2 did not arrive whole", what));

    // A sixth credit that comes in time carries the sixth word and restarts
    // the timer, and the codec is drained long before the timer could expire
    // again. A close therefore ends the packet after exactly the five words
    // that the held credits carried, and a grant that meets the close must
    // not add a word to the closed branch.
    if (cuts != 0) pipe_check_cut(what, HELD, out_vc, pkt, 1'b0, HELD_WORDS);
    held_ctl.log_rx = 1'b0;
    if (cuts == 0) whole++;
    else cut++;
  end
  if (whole == 0 || cut == 0)
    sb.error($sformatf("pipe_inflight_cut, sink: %0d rounds whole and %0d cut, expected both",
                       whole, cut));
  $display("PIPE INFLIGHT sink close: %0d rounds whole, %0d cut", whole, cut);
  codec_restart(HELD, 32);
  tmo_set(HELD, 0, 0);
  cfg_commit();
endtask

// Source abort: the source pauses for a swept number of cycles around its
// limit before the rest of the packet, so that the next word arrives as the
// timer expires. Port 3 waits for the same output VC. A gap within the
// limit must never cut the packet.
task automatic pipe_source_sweep();
  localparam int SRC   = 1;
  localparam int VC    = 6;
  localparam int SINK  = 4;
  localparam int LIMIT = 48;
  int out_vc, whole, cut;

  tmo_set(SRC, LIMIT, 0);
  cfg_commit();
  port_ctl_h[SRC].pace = 1'b0;
  out_vc = model_out_vc(SRC, VC, SINK);
  whole = 0;
  cut = 0;

  for (int pause = LIMIT - 8; pause <= LIMIT + 16; pause++) begin
    grm_packet pkt;
    int cuts, eeps;
    longint last_in, last_out, next_in;
    string what;

    what = $sformatf("pipe_inflight_cut, source pause of %0d cycles", pause);
    cuts = model_cut_count();
    eeps = tmo_eeps[SINK][out_vc];
    pipe_gap_clear(SRC, VC);
    pkt = new_packet(SINK, 90);
    send(SRC, VC, tmo_piece(pkt, 0, 5));
    tmo_wait_sent(SRC);
    send(3, VC, new_packet(SINK, 30));

    // the fifth word has left long before the timer can expire
    repeat (20) @(posedge clk);
    last_out = tmo_data_cycle[SINK][out_vc];
    repeat (pause - 21) @(posedge clk);
    last_in = pipe_rx_last[SRC][VC];
    send(SRC, VC, tmo_piece(pkt, 5, pkt.words.size() - 5));
    send(SRC, VC, new_packet(SINK, 17));
    for (int c = 0; c < 1000 && pipe_rx_last[SRC][VC] == last_in; c++) @(posedge clk);
    next_in = pipe_rx_last[SRC][VC];
    expect_quiet(what);
    pipe_check_ends(what);

    cuts = model_cut_count() - cuts;
    pipe_check_eeps(what, SINK, out_vc, eeps, model_cut_count() - cuts);
    if (cuts != 0 && pipe_rx_gap[SRC][VC] <= LIMIT)
      sb.error($sformatf("%s: packet cut although no gap between its words exceeded %0d cycles (largest %0d)",
                         what, LIMIT, pipe_rx_gap[SRC][VC]));

    // The run condition holds at least from the cycle after the last word
    // before the pause left on the transmit pins to the cycle before the next
    // word came in, so a pause that long past the limit must cut the packet,
    // and its EEP must follow that last word within the limit plus 16.
    if (cuts == 0 && next_in - last_out - 1 > longint'(LIMIT))
      sb.error($sformatf("%s: packet not cut, although the next word came in %0d cycles after the last word left",
                         what, next_in - last_out));
    if (cuts != 0 && tmo_eep_after[SINK][out_vc] != last_out)
      sb.error($sformatf("%s: the EEP follows a word sent in cycle %0d, not the fifth word sent in cycle %0d",
                         what, tmo_eep_after[SINK][out_vc], last_out));
    if (cuts != 0 && tmo_eep_cycle[SINK][out_vc] - last_out > longint'(LIMIT + TMO_BOUND))
      sb.error($sformatf("%s: EEP %0d cycles after the last word before the pause, bound %0d",
                         what, tmo_eep_cycle[SINK][out_vc] - last_out, LIMIT + TMO_BOUND));
    if (cuts == 0) whole++;
    else cut++;
  end
  if (whole == 0 || cut == 0)
    sb.error($sformatf("pipe_inflight_cut, source: %0d rounds whole and %0d cut, expected both",
                       whole, cut));
  $display("PIPE INFLIGHT source abort: %0d rounds whole, %0d cut", whole, cut);
  tmo_set(SRC, 0, 0);
  cfg_commit();
  port_ctl_h[SRC].pace = 1'b1;
endtask

// Port down: the link of port 5 falls at a swept cycle from the first word
// of a packet to it, so that grants to the port are in flight. After the
// link returns, packets from both inputs on the same output VC must arrive
// whole, with nothing of the cut packet among them.
task automatic pipe_down_sweep();
  localparam int SRC  = 1;
  localparam int VC   = 7;
  localparam int SINK = 5;
  grm_port_ctl sink_ctl;

  sink_ctl = port_ctl(SINK);
  port_ctl_h[SRC].pace = 1'b0;
  sink_ctl.loosen_on_down = 1'b1;

  for (int offset = 0; offset < 16; offset++) begin
    grm_packet pkt;
    string what;

    what = $sformatf("pipe_inflight_cut, port %0d down %0d cycles after the first word", SINK,
                     offset + 4);
    pkt = new_packet(offset % 2 == 0 ? SINK : PIPE_LA_WHOLE, 200);
    send(SRC, VC, pkt);
    send(2, VC, new_packet(SINK, 40));
    for (int c = 0; c < 2000 && pkt.first_cycle < 0; c++) @(posedge clk);
    while (longint'(tb_cycle) < pkt.first_cycle + 4 + offset) @(posedge clk);
    model_set_uncertain(SINK, 1);
    sink_ctl.link_req = 1'b0;
    repeat (30) @(posedge clk);
    sink_ctl.link_req = 1'b1;
    wait_port_up(SINK);
    model_set_uncertain(SINK, 0);
    wait_quiet(20000);

    send(SRC, VC, new_packet(SINK, 33));
    send(2, VC, new_packet(PIPE_LA_WHOLE, 45));
    send(3, VC, new_packet(SINK, 9));
    expect_quiet(what);
    pipe_check_ends(what);
  end
  sink_ctl.loosen_on_down = 1'b0;
  port_ctl_h[SRC].pace = 1'b1;
endtask

task automatic test_pipe_inflight_cut();
  cfg_route(PIPE_LA_WHOLE, 1 << 5, MODE_SINGLE, 0);
  cfg_commit();
  pipe_source_sweep();
  pipe_sink_sweep();
  tmo_check_spills("pipe_inflight_cut");

  // The model cannot tell which packets a link loss cut, so the spill
  // counters are not compared after it.
  cfg_route(PIPE_LA_WHOLE, 1 << 5, MODE_SINGLE, 0);
  cfg_commit();
  pipe_down_sweep();
endtask

// ============================================================================
// pipe_last_credit
// ============================================================================
// The codec of port 6 holds one credit per VC, so every word takes the last
// credit of its output VC. Ports 1 and 2 compete for output VC 2 with whole
// and deleted packets, and port 3 keeps other VCs of the port busy. A credit
// taken twice shows at the codec as a word without credit.
task automatic test_pipe_last_credit();
  localparam int SINK = 6;

  cfg_route(PIPE_LA_WHOLE, 1 << SINK, MODE_SINGLE, 0);
  cfg_route(PIPE_LA_DELETED, 1 << SINK, MODE_SINGLE, 1 << SINK);
  cfg_commit();
  port_ctl(1).pace = 1'b0;
  port_ctl(2).pace = 1'b0;

  for (int pass = 0; pass < 2; pass++) begin
    port_ctl_h[SINK].withhold_pct = pass * 40;
    codec_restart(SINK, 1);
    for (int i = 0; i < 80; i++) begin
      send(1, 2, new_packet($urandom_range(1) != 0 ? PIPE_LA_DELETED : PIPE_LA_WHOLE,
                            1 + $urandom_range(30)));
      send(2, 2, new_packet($urandom_range(1) != 0 ? SINK : PIPE_LA_WHOLE,
                            1 + $urandom_range(30)));
      if (i % 8 == 0) begin
        send(3, 0, new_packet(PIPE_LA_WHOLE, 60));
        send(3, 1, new_packet(SINK, 61));
      end
    end
    expect_quiet($sformatf("pipe_last_credit, pass %0d", pass), 200000);
  end
  port_ctl_h[SINK].withhold_pct = 0;
  codec_restart(SINK, 32);
  set_pacing(1'b1);
endtask

// ============================================================================
// pipe_flush_waiting
// ============================================================================
// A packet of port 2 waits for output VC 0 of port 3, which a packet of
// port 4 holds without credit, when port 2 is flushed. After the flush the
// same input VC sends packets to other ports, and only then is the output VC
// of port 3 freed. The flushed packet must leave nothing behind that sends
// the later packets its way.
task automatic test_pipe_flush_waiting();
  localparam int PORT = 2;
  localparam int HELD = 3;
  localparam int SLOW = 5;
  int destinations[4] = '{6, 7, 8, 6};

  // output VC 0 of port 3 owned by port 4 and given no credit
  port_ctl_h[HELD].starve[0] = 1'b1;
  codec_restart(HELD, 32);
  send(4, 0, new_packet(HELD, 64));
  repeat (100) @(posedge clk);

  // the waiting packet, and a stream to a slow port that reads links
  send(PORT, 0, new_packet(HELD, 40));
  port_ctl_h[SLOW].drain_pct = 20;
  codec_restart(SLOW, 4);
  send(PORT, 1, new_packet(SLOW, 900));
  for (int c = 0; c < 4000 && port_ctl(PORT).words_sent < 50; c++) @(posedge clk);

  model_allow_cut(PORT, 1);
  @(negedge clk);
  for (int unsigned address = 0; address < BUF_WORDS; address++)
    dut.g_port[PORT].u_ibuf.u_lists.u_link_ram.flip_bit(address, 3);
  port_ctl_h[SLOW].drain_pct = 100;
  tmo_wait_ready(PORT, 1'b0, 2000, "pipe_flush_waiting");
  tmo_wait_ready(PORT, 1'b1, 5000, "pipe_flush_waiting");
  apb_write(REG_ERROR, 32'(1) << ERR_INTEGRITY);
  repeat (500) @(posedge clk);
  model_drop_input(PORT);
  model_allow_cut(PORT, 0);

  // later packets of the same input VC, then the held output VC freed
  foreach (destinations[i]) send(PORT, 0, new_packet(destinations[i], 30 + 8 * i));
  repeat (400) @(posedge clk);
  port_ctl_h[HELD].starve[0] = 1'b0;
  expect_quiet("pipe_flush_waiting");
  pipe_check_ends("pipe_flush_waiting");

  // and the input VC to the port of the flushed packet
  send(PORT, 0, new_packet(HELD, 50));
  send(PORT, 0, new_packet(7, 21));
  expect_quiet("pipe_flush_waiting, to port 3 again");
  codec_restart(SLOW, 32);
endtask

// ============================================================================
// pipe_repeated_close
// ============================================================================
// Owners of output VC 3 of port 6 are closed one after another by the sink
// timer while the codec holds back every credit of that VC, so EEPs pile up
// owed until the output VC takes no new owner. Once credits return, every
// closed packet must end with its own EEP and the others arrive whole.
localparam int PIPE_EEP_HOLD = 5;

task automatic pipe_closes(input int packets, input string what);
  localparam int HELD  = 6;
  localparam int VC    = 3;
  localparam int LIMIT = 40;
  int sources[8] = '{1, 2, 3, 4, 5, 7, 8, 9};
  int spilled_before[8];
  int eeps, cuts, spilled, expected;
  longint start, released;

  cfg_route(PIPE_LA_WHOLE, 1 << HELD, MODE_SINGLE, 0);
  tmo_set(HELD, 0, LIMIT);
  cfg_commit();
  port_ctl_h[HELD].starve[VC] = 1'b1;
  codec_restart(HELD, 32);
  eeps = tmo_eeps[HELD][VC];
  cuts = model_cut_count();

  for (int i = 0; i < 8; i++) begin
    logic [31:0] value;
    tmo_read_counter(320 + 8 * sources[i] + VC, value);
    spilled_before[i] = int'(value);
  end
  // A close sends nothing before its EEP, so the scoreboard gives each bare
  // EEP to the oldest packet it waits for. The packets are spaced by a close
  // so that they become owners in the order they are sent.
  for (int i = 0; i < packets; i++) begin
    send(sources[i % 8], VC, new_packet(i % 2 == 0 ? PIPE_LA_WHOLE : HELD, 24 + 8 * i));
    repeat (LIMIT + TMO_BOUND + 24) @(posedge clk);
  end

  // other VCs of the port keep moving meanwhile
  for (int v = 0; v < NUM_VCS; v++)
    if (v != VC) send(1, v, new_packet(PIPE_LA_WHOLE, 40 + 8 * v));

  // each close shows as a spilled packet at its input
  spilled = 0;
  start = longint'(tb_cycle);
  while (longint'(tb_cycle) < start + longint'(packets * (LIMIT + TMO_BOUND + 24) + 200)) begin
    int total;
    total = 0;
    for (int i = 0; i < 8; i++) begin
      logic [31:0] value;
      tmo_read_counter(320 + 8 * sources[i] + VC, value);
      total += int'(value) - spilled_before[i];
    end
    if (total != spilled) begin
      $display("%s: %0d of %0d owners closed by cycle %0d", what, total, packets, tb_cycle);
      spilled = total;
    end
  end
  // An output VC that owes five EEPs takes no new owner. Every packet is
  // sent after the close of the one before it, so no owner is taken on in
  // flight, exactly five owners are closed without credit, and the packets
  // after them wait whole for the credits.
  expected = packets < PIPE_EEP_HOLD ? packets : PIPE_EEP_HOLD;
  if (spilled != expected)
    sb.error($sformatf({"%s: %0d of %0d owners closed after %0d cycles without credit, ",
                        "limit %0d, expected %0d"}, what, spilled, packets,
                       tb_cycle - start, LIMIT, expected));
  if (tmo_eeps[HELD][VC] != eeps)
    sb.error($sformatf("%s: %0d EEPs on <%0d,%0d> before any credit", what,
                       tmo_eeps[HELD][VC] - eeps, HELD, VC));

  released = longint'(tb_cycle);
  port_ctl_h[HELD].starve[VC] = 1'b0;
  expect_quiet(what);
  if (tmo_eep_after[HELD][VC] >= released)
    sb.error($sformatf("%s: a word left on <%0d,%0d> in cycle %0d ahead of an owed EEP", what,
                       HELD, VC, tmo_eep_after[HELD][VC]));
  if (tmo_eeps[HELD][VC] - eeps != spilled)
    sb.error($sformatf("%s: %0d EEPs on <%0d,%0d> for %0d closed packets", what,
                       tmo_eeps[HELD][VC] - eeps, HELD, VC, spilled));
  tmo_check_cuts(what, cuts, spilled);

  // the output VC carries whole packets again
  send(2, VC, new_packet(HELD, 50));
  expect_quiet({what, ", next packet"});
  tmo_set(HELD, 0, 0);
  cfg_commit();
  tmo_check_spills(what);
endtask

task automatic test_pipe_repeated_close();
  pipe_closes(2, "pipe_repeated_close, two closes");
  pipe_closes(5, "pipe_repeated_close, five closes");
  pipe_closes(7, "pipe_repeated_close, seven closes");
endtask

task automatic test_pipe_many_closes();
  pipe_closes(12, "pipe_many_closes, twelve closes");
endtask

// ============================================================================
// pipe_spill_second_word
// ============================================================================
// A deleted packet of 20 bytes to port 6 leaves two of its three output
// words, and the second word of its tail waits for a credit that comes only
// after the sink timer has discarded it. Meanwhile the same input VC
// finishes a later packet, delivered whole, spilled at its lookup, or both.
// The SPILL counters of every input VC must agree with the model.
task automatic pipe_second_word(input int later[$], input string what);
  localparam int SRC   = 1;
  localparam int VC    = 2;
  localparam int HELD  = 6;
  localparam int LIMIT = 120;
  int cuts, spilled;

  tmo_clog(HELD, 2);
  cuts = model_cut_count();
  spilled = model_spill_count(SRC, VC);
  send(SRC, VC, new_packet(HELD, 20));
  foreach (later[i]) send(SRC, VC, new_packet(later[i], 30));
  repeat (LIMIT + 200) @(posedge clk);
  tmo_unclog(HELD);
  expect_quiet(what);
  tmo_check_cuts(what, cuts, 1);
  $display("PIPE SPILL %s: model counts %0d spilled packets on <%0d,%0d>", what,
           model_spill_count(SRC, VC) - spilled, SRC, VC);
  tmo_check_spills(what);
  codec_restart(HELD, 32);
endtask

task automatic test_pipe_spill_second_word();
  tmo_set(6, 0, 120);
  cfg_commit();
  sb.max_errors += 8;
  pipe_second_word('{4}, "pipe_spill_second_word, later packet whole");
  pipe_second_word('{15}, "pipe_spill_second_word, later packet spilled at its lookup");
  pipe_second_word('{4, 15}, "pipe_spill_second_word, one whole and one spilled");
  tmo_set(6, 0, 0);
  cfg_commit();
endtask

// ============================================================================
// pipe_spill_interleaved
// ============================================================================
// Deleted packets of 20 bytes from one input VC to two or three clogged
// outputs, each leaving a second word that its sink timer discards. The
// outputs are released one at a time, in an order of their own, so the
// discards are reported in either order, and the same input VC finishes
// later packets before, between and after them. With five or more later
// packets a report comes after its packet's mark has been forgotten at the
// input. Every SPILL counter must agree with the model.
localparam int PIPE_SPILL_SRC = 1;
localparam int PIPE_SPILL_VC  = 5;

// Later packets of the input VC, whole to port 4 or spilled at their lookup
task automatic pipe_spill_later(input int packets);
  for (int i = 0; i < packets; i++)
    send(PIPE_SPILL_SRC, PIPE_SPILL_VC, new_packet($urandom_range(3) == 0 ? 15 : 4,
                                                   24 + 8 * $urandom_range(3)));
endtask

task automatic pipe_spill_phase(input int held[$], input int limits[$], input int order[$],
                                input int later[$], input string what);
  int cuts;

  foreach (held[i]) tmo_set(held[i], 0, limits[i]);
  cfg_commit();
  foreach (held[i]) tmo_clog(held[i], 2);
  cuts = model_cut_count();

  foreach (held[i]) begin
    send(PIPE_SPILL_SRC, PIPE_SPILL_VC, new_packet(held[i], 20));
    pipe_spill_later(later[i]);
  end
  repeat (300) @(posedge clk);

  foreach (order[k]) begin
    tmo_unclog(held[order[k]]);
    pipe_spill_later(later[held.size() + k]);
    repeat (100) @(posedge clk);
  end
  expect_quiet(what);
  tmo_check_cuts(what, cuts, held.size());
  $display("PIPE SPILL %s: model counts %0d spilled packets on <%0d,%0d>", what,
           model_spill_count(PIPE_SPILL_SRC, PIPE_SPILL_VC), PIPE_SPILL_SRC, PIPE_SPILL_VC);
  tmo_check_spills(what);

  foreach (held[i]) begin
    tmo_set(held[i], 0, 0);
    codec_restart(held[i], 32);
  end
  cfg_commit();
endtask

task automatic test_pipe_spill_interleaved();
  int later[$];

  pipe_spill_phase('{6, 7}, '{60, 100}, '{0, 1}, '{1, 0, 1, 0},
                   "pipe_spill_interleaved, first expires and is released first");
  pipe_spill_phase('{6, 7}, '{100, 60}, '{1, 0}, '{2, 0, 0, 0},
                   "pipe_spill_interleaved, second expires and is released first");
  pipe_spill_phase('{6, 7}, '{60, 100}, '{1, 0}, '{0, 6, 3, 0},
                   "pipe_spill_interleaved, released after the marks are forgotten");
  pipe_spill_phase('{6, 7}, '{60, 100}, '{0, 1}, '{0, 4, 1, 2},
                   "pipe_spill_interleaved, released about the oldest mark");

  later.delete();
  repeat (6) later.push_back($urandom_range(4));
  pipe_spill_phase('{6, 7, 8}, '{120, 60, 90}, '{2, 0, 1}, later,
                   "pipe_spill_interleaved, three outputs, later packets at random");
  later.delete();
  repeat (6) later.push_back($urandom_range(7));
  pipe_spill_phase('{8, 6, 7}, '{50, 150, 100}, '{1, 2, 0}, later,
                   "pipe_spill_interleaved, three outputs, more later packets");
endtask

// ============================================================================
// pipe_spill_branches_late
// ============================================================================
// A multicast of 20 bytes from <1,5>, deleted on ports 6 and 7, leaves two
// words on each branch, and both second words wait for credits that the
// codecs hold back. Later packets of the same input VC leave meanwhile, so
// the discards can come after the packet's mark is forgotten at the input.
// The sink timers close both branches, and a second word is discarded only
// when the EEP of its close takes a credit. The codecs therefore return
// credits to the two outputs as far apart as the timers' limits, so that
// the discards come in the same cycle, in consecutive cycles or far apart,
// or one branch gets its credit. The packet must count once in every case.
localparam int PIPE_LA_FORKED = 147;

task automatic pipe_branches_late(input int limits[2], input int later, input bit release_one,
                                  input string what);
  int held[2] = '{6, 7};
  int out_vc[2];
  int eeps[2];
  int gap;
  int cuts;

  foreach (held[i]) tmo_set(held[i], 0, limits[i]);
  cfg_commit();
  foreach (held[i]) tmo_clog(held[i], 2);
  cuts = model_cut_count();

  send(PIPE_SPILL_SRC, PIPE_SPILL_VC, new_packet(PIPE_LA_FORKED, 20));
  for (int i = 0; i < later; i++)
    send(PIPE_SPILL_SRC, PIPE_SPILL_VC, new_packet(4, 24 + 8 * (i % 3)));
  if (release_one) begin
    repeat (100) @(posedge clk);
    tmo_unclog(held[1]);
  end
  repeat (limits[0] > limits[1] ? limits[0] + 200 : limits[1] + 200) @(posedge clk);

  // credits back to the two outputs gap cycles apart
  foreach (held[i]) begin
    out_vc[i] = model_out_vc(PIPE_SPILL_SRC, PIPE_SPILL_VC, held[i]);
    eeps[i] = tmo_eeps[held[i]][out_vc[i]];
  end
  gap = release_one ? 0 : limits[1] - limits[0];
  tmo_unclog(held[0]);
  repeat (gap) @(posedge clk);
  tmo_unclog(held[1]);
  expect_quiet(what);
  tmo_check_cuts(what, cuts, release_one ? 1 : 2);
  if (!release_one) begin
    foreach (held[i])
      if (tmo_eeps[held[i]][out_vc[i]] != eeps[i] + 1)
        sb.error($sformatf("%s: %0d EEPs on <%0d,%0d> after the release, expected 1", what,
                           tmo_eeps[held[i]][out_vc[i]] - eeps[i], held[i], out_vc[i]));
    if (gap != 0 && tmo_eep_cycle[held[0]][out_vc[0]] == tmo_eep_cycle[held[1]][out_vc[1]])
      sb.error($sformatf("%s: both EEPs sent in cycle %0d, expected %0d cycles apart", what,
                         tmo_eep_cycle[held[0]][out_vc[0]], gap));
    $display("PIPE SPILL %s: EEPs sent in cycles %0d and %0d", what,
             tmo_eep_cycle[held[0]][out_vc[0]], tmo_eep_cycle[held[1]][out_vc[1]]);
  end
  $display("PIPE SPILL %s: model counts %0d spilled packets on <%0d,%0d>", what,
           model_spill_count(PIPE_SPILL_SRC, PIPE_SPILL_VC), PIPE_SPILL_SRC, PIPE_SPILL_VC);
  tmo_check_spills(what);

  foreach (held[i]) begin
    tmo_set(held[i], 0, 0);
    codec_restart(held[i], 32);
  end
  cfg_commit();
endtask

task automatic test_pipe_spill_branches_late();
  cfg_route(PIPE_LA_FORKED, (1 << 6) | (1 << 7), MODE_MCAST, (1 << 6) | (1 << 7));
  cfg_commit();
  pipe_branches_late('{150, 150}, 6, 1'b0, "pipe_spill_branches_late, same cycle, mark forgotten");
  pipe_branches_late('{150, 151}, 6, 1'b0, "pipe_spill_branches_late, next cycle, mark forgotten");
  pipe_branches_late('{120, 260}, 9, 1'b0, "pipe_spill_branches_late, far apart, mark forgotten");
  pipe_branches_late('{150, 151}, 5, 1'b0, "pipe_spill_branches_late, next cycle, oldest mark");
  pipe_branches_late('{150, 150}, 4, 1'b0, "pipe_spill_branches_late, same cycle, mark kept");
  pipe_branches_late('{150, 0}, 7, 1'b1, "pipe_spill_branches_late, one branch delivered");
  pipe_branches_late('{150, 151}, 14, 1'b0, "pipe_spill_branches_late, next cycle, fourteen later");
endtask

// ============================================================================
// pipe_spill_port_down
// ============================================================================
// A deleted packet of 20 bytes leaves two words at each of its outputs, and
// the second word of its tail waits for a credit when the link of an output
// falls. The router drops the second word, and the codec drops the two words
// it received. The packet counts once, also when another branch of it loses
// its second word to a sink timer or to a second link loss, and also after
// later packets of the input VC have left.
task automatic pipe_link_loss(input int port);
  grm_port_ctl ctl;
  ctl = port_ctl(port);
  ctl.report_lost = 1'b1;
  ctl.link_req = 1'b0;
  repeat (30) @(posedge clk);
  ctl.link_req = 1'b1;
  wait_port_up(port);
  ctl.report_lost = 1'b0;
endtask

task automatic pipe_port_down(input int address, input int later, input int second_loss,
                              input string what);
  int held[2] = '{6, 7};

  tmo_set(7, 0, second_loss == 1 ? 150 : 0);
  cfg_commit();
  foreach (held[i]) tmo_clog(held[i], 2);

  send(PIPE_SPILL_SRC, PIPE_SPILL_VC, new_packet(address, 20));
  for (int i = 0; i < later; i++)
    send(PIPE_SPILL_SRC, PIPE_SPILL_VC, new_packet(4, 24 + 8 * (i % 3)));
  repeat (100) @(posedge clk);
  pipe_link_loss(6);
  if (second_loss == 2) pipe_link_loss(7);
  repeat (200) @(posedge clk);

  foreach (held[i]) tmo_unclog(held[i]);
  expect_quiet(what);
  $display("PIPE SPILL %s: model counts %0d spilled packets on <%0d,%0d>", what,
           model_spill_count(PIPE_SPILL_SRC, PIPE_SPILL_VC), PIPE_SPILL_SRC, PIPE_SPILL_VC);
  tmo_check_spills(what);

  // the output VCs carry whole packets again
  send(PIPE_SPILL_SRC, PIPE_SPILL_VC, new_packet(PIPE_LA_FORKED, 20));
  expect_quiet({what, ", next packet"});
  tmo_set(7, 0, 0);
  cfg_commit();
  foreach (held[i]) codec_restart(held[i], 32);
endtask

task automatic test_pipe_spill_port_down();
  cfg_route(PIPE_LA_FORKED, (1 << 6) | (1 << 7), MODE_MCAST, (1 << 6) | (1 << 7));
  cfg_commit();
  pipe_port_down(6, 0, 0, "pipe_spill_port_down, unicast");
  pipe_port_down(6, 7, 0, "pipe_spill_port_down, unicast, mark forgotten");
  pipe_port_down(PIPE_LA_FORKED, 0, 0, "pipe_spill_port_down, multicast, other branch delivered");
  pipe_port_down(PIPE_LA_FORKED, 0, 1, "pipe_spill_port_down, multicast, other branch timed out");
  pipe_port_down(PIPE_LA_FORKED, 6, 1,
                 "pipe_spill_port_down, multicast, other branch timed out, mark forgotten");
  pipe_port_down(PIPE_LA_FORKED, 2, 2, "pipe_spill_port_down, multicast, both links lost");
  pipe_port_down(PIPE_LA_FORKED, 8, 2, "pipe_spill_port_down, multicast, both links lost, mark forgotten");
endtask

// ============================================================================
// pipe_spill_forgotten
// ============================================================================
// A multicast of 20 bytes from <1,5>, deleted on ports 6 and 7, holds the
// second word of its tail at a clogged output while fourteen later packets
// of the input VC leave, so its input forgets it. The eighth of them is a
// deleted packet of 20 bytes to port 8, whose packet number is the same
// modulo eight and whose second word is held there too. Sink timers discard
// the held words after both packets are forgotten, in the order set by the
// limits. Each packet must count once.
localparam int PIPE_FORGOTTEN_LATER = 14;
localparam int PIPE_FORGOTTEN_ALIAS = 7;
localparam int PIPE_FORGOTTEN_CHECK = 450;

task automatic pipe_forgotten(input int limits[3], input string what);
  int held[3] = '{6, 7, 8};
  int cuts;

  foreach (held[i]) tmo_set(held[i], 0, limits[i]);
  cfg_commit();
  foreach (held[i]) if (limits[i] != 0) tmo_clog(held[i], 2);
  cuts = model_cut_count();

  send(PIPE_SPILL_SRC, PIPE_SPILL_VC, new_packet(PIPE_LA_FORKED, 20));
  for (int i = 0; i < PIPE_FORGOTTEN_LATER; i++) begin
    if (i == PIPE_FORGOTTEN_ALIAS) send(PIPE_SPILL_SRC, PIPE_SPILL_VC, new_packet(8, 20));
    else send(PIPE_SPILL_SRC, PIPE_SPILL_VC, new_packet(4, 24 + 8 * (i % 3)));
  end
  // before the first timer expires, both held words are of packets that
  // their input has forgotten, under one packet number
  repeat (PIPE_FORGOTTEN_CHECK) @(posedge clk);
  begin
    int vc7, vc8;
    vc7 = model_out_vc(PIPE_SPILL_SRC, PIPE_SPILL_VC, 7);
    vc8 = model_out_vc(PIPE_SPILL_SRC, PIPE_SPILL_VC, 8);
    if (!(dut.g_egress[7].u_txp.second_valid[vc7] && dut.g_egress[8].u_txp.second_valid[vc8] &&
          dut.g_egress[7].u_txp.second_age[vc7] == PKT_GONE &&
          dut.g_egress[8].u_txp.second_age[vc8] == PKT_GONE &&
          dut.g_egress[7].u_txp.second_seq[vc7] == dut.g_egress[8].u_txp.second_seq[vc8]))
      sb.error($sformatf("%s: the second words on <7,%0d> and <8,%0d> are not both held for forgotten packets of one number",
                         what, vc7, vc8));
  end
  repeat ((limits[1] > limits[2] ? limits[1] : limits[2]) + 300 - PIPE_FORGOTTEN_CHECK)
    @(posedge clk);

  foreach (held[i]) if (limits[i] != 0) tmo_unclog(held[i]);
  expect_quiet(what);
  tmo_check_cuts(what, cuts, limits[0] != 0 ? 3 : 2);
  $display("PIPE SPILL %s: model counts %0d spilled packets on <%0d,%0d>", what,
           model_spill_count(PIPE_SPILL_SRC, PIPE_SPILL_VC), PIPE_SPILL_SRC, PIPE_SPILL_VC);
  tmo_check_spills(what);

  foreach (held[i]) begin
    tmo_set(held[i], 0, 0);
    if (limits[i] != 0) codec_restart(held[i], 32);
  end
  cfg_commit();
endtask

task automatic test_pipe_spill_forgotten();
  cfg_route(PIPE_LA_FORKED, (1 << 6) | (1 << 7), MODE_MCAST, (1 << 6) | (1 << 7));
  cfg_commit();
  pipe_forgotten('{0, 800, 550}, "pipe_spill_forgotten, later packet discards first");
  pipe_forgotten('{0, 550, 800}, "pipe_spill_forgotten, multicast discards first");
  pipe_forgotten('{500, 800, 650}, "pipe_spill_forgotten, later packet between two branches");
  pipe_forgotten('{650, 650, 500}, "pipe_spill_forgotten, both branches in one cycle");
  pipe_forgotten('{650, 651, 800}, "pipe_spill_forgotten, both branches in consecutive cycles");
endtask

// ============================================================================
// pipe_spill_dropped_tail
// ============================================================================
// A whole packet of 12 words from <1,3> streams to port 5, and the link of
// port 5 falls at a swept cycle after the packet's first word reached the
// codec, so that the codec always holds part of it. In
// some attempts the tail was granted while the port was up and is dropped
// at the transmit port, after its input has released the packet. The codec
// drops the words it received, and the packet counts once as spilled. An
// end word on the pins in the cycle the link falls is void at the codec,
// and a packet that lost only that word is not spilled.
localparam int PIPE_LA_DROP    = 149;
localparam int PIPE_DROP_SRC   = 1;
localparam int PIPE_DROP_VC    = 3;
localparam int PIPE_DROP_SINK  = 5;
localparam int PIPE_DROP_TRIES = 24;

int pipe_tails_dropped = 0;

always @(posedge clk)
  if (dut.g_egress[PIPE_DROP_SINK].u_txp.drop_word && dut.g_egress[PIPE_DROP_SINK].u_txp.grant.tail)
    pipe_tails_dropped++;

task automatic test_pipe_spill_dropped_tail();
  grm_port_ctl ctl, src;
  int dropped, void_ends;

  ctl = port_ctl(PIPE_DROP_SINK);
  src = port_ctl(PIPE_DROP_SRC);
  cfg_route(PIPE_LA_DROP, 1 << PIPE_DROP_SINK, MODE_SINGLE, 0);
  cfg_commit();
  src.pace = 1'b0;
  dropped = 0;
  void_ends = 0;

  for (int attempt = 0; attempt < PIPE_DROP_TRIES; attempt++) begin
    grm_packet stream;
    int tails, voids, out_vc;
    longint words;
    string what;

    what = $sformatf("pipe_spill_dropped_tail, link down %0d cycles after the first word out",
                     attempt);
    out_vc = model_out_vc(PIPE_DROP_SRC, PIPE_DROP_VC, PIPE_DROP_SINK);
    tails = pipe_tails_dropped;
    voids = model_packet_count(PACKETS_VOID, PIPE_DROP_SINK, out_vc);
    words = ctl.words_on_vc[out_vc];
    stream = new_packet(PIPE_LA_DROP, 12 * 8 - 3);
    send(PIPE_DROP_SRC, PIPE_DROP_VC, stream);
    for (int c = 0; c < 2000 && ctl.words_on_vc[out_vc] == words; c++) @(posedge clk);
    repeat (attempt) @(posedge clk);

    model_set_uncertain(PIPE_DROP_SINK, 1);
    ctl.report_lost = 1'b1;
    ctl.link_req = 1'b0;
    repeat (30) @(posedge clk);
    ctl.link_req = 1'b1;
    wait_port_up(PIPE_DROP_SINK);
    ctl.report_lost = 1'b0;
    model_set_uncertain(PIPE_DROP_SINK, 0);

    expect_quiet(what);
    tmo_check_spills(what);
    dropped += pipe_tails_dropped - tails;
    void_ends += model_packet_count(PACKETS_VOID, PIPE_DROP_SINK, out_vc) - voids;
  end

  $display("PIPE SPILL pipe_spill_dropped_tail: %0d tails dropped at the transmit port, %0d end words void in %0d attempts",
           dropped, void_ends, PIPE_DROP_TRIES);
  if (dropped == 0) sb.error("pipe_spill_dropped_tail: no tail was dropped at the transmit port");
  src.pace = 1'b1;
endtask

// ============================================================================
// Source timer edge
// ============================================================================
// Every cycle below is that of the clock edge at which the switch samples the
// pin (receive word, transmit credit) or the monitor sees the transmitted
// word. A received word is held from its sampling edge, a credit sampled at
// edge c can carry a word from cycle c on, and a word on the transmit pins was
// received by its branch before that edge.
localparam int PIPE_EDGE_SRC   = 1;
localparam int PIPE_EDGE_VC    = 4;
localparam int PIPE_EDGE_SINK  = 3;
localparam int PIPE_EDGE_WORDS = 12;
localparam int PIPE_EDGE_NONE  = -1000;

longint pipe_rx_count    [NUM_PORTS][NUM_VCS];
longint pipe_tx_count    [NUM_PORTS][NUM_VCS];
longint pipe_tx_watch    [NUM_PORTS][NUM_VCS];
longint pipe_tx_seen     [NUM_PORTS][NUM_VCS];
longint pipe_credit_last [NUM_PORTS][NUM_VCS];

always @(posedge clk) begin
  for (int p = 1; p < NUM_PORTS; p++) begin
    if (link_up[p] === 1'b1 && port_ready[p] === 1'b1) begin
      if (rx_valid[p] === 1'b1) pipe_rx_count[p][int'(rx_vc[p])]++;
      if (tx_valid[p] === 1'b1) begin
        int v;
        v = int'(tx_vc[p]);
        pipe_tx_count[p][v]++;
        if (pipe_tx_count[p][v] == pipe_tx_watch[p][v]) pipe_tx_seen[p][v] = longint'(tb_cycle);
      end
    end
    for (int v = 0; v < NUM_VCS; v++)
      if (tx_credit[p][v] === 1'b1) pipe_credit_last[p][v] = longint'(tb_cycle);
  end
end

typedef struct {
  longint gap;
  longint after_out;
  longint after_credit;
  longint last_out;
  longint eep_delay;
  bit     cut;
} pipe_edge_t;

// Called at a falling edge. A word queued there is sampled at the second
// rising edge after it.
task automatic pipe_edge_send_at(input int port, input int vc, input grm_packet piece,
                                 input longint sample);
  while (longint'(tb_cycle) + 1 < sample) @(negedge clk);
  send(port, vc, piece);
endtask

// One packet of PIPE_EDGE_WORDS words to a free output, with a pause after
// its first words. When starved, the codec holds back the credit of the last
// word before the pause and gives it in a chosen cycle. The next word is
// sampled the given distance after the last word, or after that credit.
task automatic pipe_edge_trial(input int unsigned limit, input int words, input bit starved,
                               input int distance, input string what,
                               output pipe_edge_t result);
  grm_port_ctl sink_ctl;
  grm_packet pkt;
  int out_vc, cuts, eeps;
  longint rx_before, last_in, credit, next_in;

  sink_ctl = port_ctl(PIPE_EDGE_SINK);
  out_vc = model_out_vc(PIPE_EDGE_SRC, PIPE_EDGE_VC, PIPE_EDGE_SINK);
  if (starved) tmo_clog(PIPE_EDGE_SINK, words - 1);
  sink_ctl.rx_log.delete();
  sink_ctl.log_rx = 1'b1;
  cuts = model_cut_count();
  eeps = tmo_eeps[PIPE_EDGE_SINK][out_vc];
  pipe_tx_watch[PIPE_EDGE_SINK][out_vc] = pipe_tx_count[PIPE_EDGE_SINK][out_vc] + words;
  pipe_tx_seen[PIPE_EDGE_SINK][out_vc] = -1;
  rx_before = pipe_rx_count[PIPE_EDGE_SRC][PIPE_EDGE_VC];

  // words before the pause
  pkt = new_packet(PIPE_LA_WHOLE, 8 * PIPE_EDGE_WORDS - 3);
  send(PIPE_EDGE_SRC, PIPE_EDGE_VC, tmo_piece(pkt, 0, words));
  for (int c = 0; c < 2000 && pipe_rx_count[PIPE_EDGE_SRC][PIPE_EDGE_VC] - rx_before < words;
       c++)
    @(negedge clk);
  last_in = pipe_rx_last[PIPE_EDGE_SRC][PIPE_EDGE_VC];

  // the credit of the last word, well after it is held
  credit = -1;
  if (starved) begin
    repeat (30) @(negedge clk);
    sink_ctl.depth[out_vc] = sink_ctl.depth[out_vc] + 1;
    credit = longint'(tb_cycle) + 1;
    pipe_edge_send_at(PIPE_EDGE_SRC, PIPE_EDGE_VC, tmo_piece(pkt, words, PIPE_EDGE_WORDS - words),
                      credit + distance);
  end else begin
    pipe_edge_send_at(PIPE_EDGE_SRC, PIPE_EDGE_VC, tmo_piece(pkt, words, PIPE_EDGE_WORDS - words),
                      last_in + distance);
  end
  for (int c = 0; c < 2000 && pipe_rx_count[PIPE_EDGE_SRC][PIPE_EDGE_VC] - rx_before < words + 1;
       c++)
    @(negedge clk);
  next_in = pipe_rx_last[PIPE_EDGE_SRC][PIPE_EDGE_VC];
  if (starved && pipe_credit_last[PIPE_EDGE_SINK][out_vc] != credit)
    sb.error($sformatf("%s: credit sampled in cycle %0d, expected %0d", what,
                       pipe_credit_last[PIPE_EDGE_SINK][out_vc], credit));

  // the timer has decided long before the codec drains
  repeat (limit + 40) @(posedge clk);
  if (starved) tmo_unclog(PIPE_EDGE_SINK);
  expect_quiet(what);
  sink_ctl.log_rx = 1'b0;

  result.gap = next_in - last_in;
  result.last_out = pipe_tx_seen[PIPE_EDGE_SINK][out_vc];
  result.after_out = next_in - result.last_out;
  result.after_credit = starved ? next_in - credit : 0;
  result.cut = model_cut_count() != cuts;
  result.eep_delay = tmo_eep_cycle[PIPE_EDGE_SINK][out_vc] - result.last_out;
  if (result.last_out < 0)
    sb.error($sformatf("%s: word %0d of the packet never left", what, words));
  pipe_check_eeps(what, PIPE_EDGE_SINK, out_vc, eeps, cuts);
  if (result.cut) begin
    pipe_check_cut(what, PIPE_EDGE_SINK, out_vc, pkt, 1'b0, words);
    if (tmo_eep_after[PIPE_EDGE_SINK][out_vc] != result.last_out)
      sb.error($sformatf("%s: the EEP follows a word sent in cycle %0d, not word %0d sent in cycle %0d",
                         what, tmo_eep_after[PIPE_EDGE_SINK][out_vc], words, result.last_out));
  end
endtask

// A sweep of the pause across the edge for one limit. The run condition
// holds from the cycle after the last word left at the latest to the cycle
// before the next word came in, so the packet must be cut once that span
// reaches the limit. It cannot hold in the cycle a word is held, so a gap of
// the limit or less never cuts, and with a starved output neither does a
// next word sampled within the limit of the credit. The cut then releases the
// wormhole within the limit plus 16 cycles. Returns the smallest cutting
// distance less the limit, or PIPE_EDGE_NONE when every distance cut.
task automatic pipe_edge_sweep(input int unsigned limit, input int words, input bit starved,
                               input int first, input int last, input string label,
                               output int edge_at);
  longint whole_max, cut_min;
  string line;

  whole_max = -1;
  cut_min = 1 << 30;
  line = "";
  for (int distance = first; distance <= last; distance++) begin
    pipe_edge_t r;
    longint measure;
    string what;

    what = $sformatf("%s, next word %0d cycles after the %s", label, distance,
                     starved ? "credit" : "last word");
    pipe_edge_trial(limit, words, starved, distance, what, r);
    measure = starved ? r.after_credit : r.gap;
    if (measure != distance)
      $display("%s: sampled %0d cycles apart", what, measure);
    line = {line, $sformatf(" %0d%s", measure, r.cut ? "c" : "w")};

    if (r.cut && r.gap <= longint'(limit))
      sb.error($sformatf("%s: packet cut with a gap of %0d cycles on the pins, limit %0d", what,
                         r.gap, limit));
    if (r.cut && starved && r.after_credit <= longint'(limit))
      sb.error($sformatf("%s: packet cut with the next word %0d cycles after the credit of the last, limit %0d",
                         what, r.after_credit, limit));
    if (!r.cut && r.after_out - 1 >= longint'(limit))
      sb.error($sformatf("%s: packet not cut, although the next word came in %0d cycles after the last word left, limit %0d",
                         what, r.after_out, limit));
    if (r.cut && !starved && r.eep_delay > longint'(limit + TMO_BOUND))
      sb.error($sformatf("%s: EEP %0d cycles after the last word, bound %0d", what, r.eep_delay,
                         limit + TMO_BOUND));
    if (r.cut && measure < cut_min) cut_min = measure;
    if (!r.cut && measure > whole_max) whole_max = measure;
  end

  $display("PIPE SOURCE EDGE %s:%s", label, line);
  edge_at = whole_max < 0 ? PIPE_EDGE_NONE : int'(cut_min) - int'(limit);
  if (cut_min == 1 << 30)
    sb.error($sformatf("%s: no cut between %0d and %0d cycles", label, first, last));
  else if (whole_max >= cut_min)
    sb.error($sformatf("%s: cut at %0d cycles but whole at %0d", label, cut_min, whole_max));
endtask

// The edge sits at one distance past the limit for every limit, since the
// run condition does not depend on the limit and the timer expires once it
// has held for the limit
task automatic pipe_edge_limits(input int words, input bit starved, input string label);
  int unsigned limits[6] = '{1, 2, 3, 4, 6, 9};
  int edges[6];

  cfg_route(PIPE_LA_WHOLE, 1 << PIPE_EDGE_SINK, MODE_SINGLE, 0);
  foreach (limits[i]) begin
    tmo_set(PIPE_EDGE_SRC, limits[i], 0);
    cfg_commit();
    pipe_edge_sweep(limits[i], words, starved, starved ? 1 : 2,
                    int'(limits[i]) + (starved ? 12 : 16),
                    $sformatf("%s, limit %0d", label, limits[i]), edges[i]);
  end
  // a sweep cut throughout says nothing of its edge
  foreach (edges[i])
    if (edges[i] != PIPE_EDGE_NONE && edges[i] != edges[$size(limits) - 1])
      sb.error($sformatf("%s: cut from %0d cycles past limit %0d but from %0d past limit %0d",
                         label, edges[i], limits[i], edges[$size(limits) - 1],
                         limits[$size(limits) - 1]));
  $display("PIPE SOURCE EDGE %s: cut from %0d cycles past the limit", label,
           edges[$size(limits) - 1]);
  tmo_set(PIPE_EDGE_SRC, 0, 0);
  cfg_commit();
endtask

// ============================================================================
// pipe_source_limit
// ============================================================================
// Source limits of a few cycles, with the words of each packet spaced at
// most that far apart on the pins to a free output. A word still in the
// write path when the timer looks must keep the packet open.
task automatic test_pipe_source_limit();
  localparam int SRC  = 1;
  localparam int VC   = 4;
  localparam int SINK = 3;
  int limits[6] = '{2, 3, 4, 5, 6, 8};

  cfg_route(PIPE_LA_WHOLE, 1 << SINK, MODE_SINGLE, 0);
  cfg_commit();
  port_ctl_h[SRC].pace = 1'b0;
  foreach (limits[i]) begin
    int limit;
    limit = limits[i];
    tmo_set(SRC, limit, 0);
    cfg_commit();
    for (int gap = 1; gap <= limit; gap++) begin
      int cuts;
      string what;
      what = $sformatf("pipe_source_limit, limit %0d, gap %0d", limit, gap);
      cuts = model_cut_count();
      pipe_gap_clear(SRC, VC);
      pipe_send_spaced(SRC, VC, new_packet(gap % 2 == 0 ? SINK : PIPE_LA_WHOLE, 70), gap);
      expect_quiet(what);
      if (model_cut_count() != cuts)
        sb.error($sformatf("%s: packet cut with its largest gap at %0d cycles", what,
                           pipe_rx_gap[SRC][VC]));
      if (pipe_rx_gap[SRC][VC] > limit)
        $display("%s: largest gap %0d cycles on the pins", what, pipe_rx_gap[SRC][VC]);
    end
  end
  pipe_back_to_back(SRC, VC, SINK);

  // edge of the cut, after the head and after three words
  pipe_edge_limits(1, 1'b0, "pipe_source_limit, pause after the head");
  pipe_edge_limits(3, 1'b0, "pipe_source_limit, pause after three words");

  tmo_set(SRC, 0, 0);
  cfg_commit();
  port_ctl_h[SRC].pace = 1'b1;
endtask

// Limit of one cycle, and packets of two to fifteen words sent whole and
// back to back, alone or with the next packet right behind. From its head to
// its tail the input VC always holds a word that no branch has received, and
// once the tail is granted the packet is no longer open, so the timer never
// runs. The check is made only on packets that crossed the pins without a gap.
task automatic pipe_back_to_back(input int src, input int vc, input int sink);
  int checked;

  tmo_set(src, 1, 0);
  cfg_commit();
  checked = 0;
  for (int i = 0; i < 28; i++) begin
    int cuts, nbytes;
    string what;

    // two packets within the quota of 16 words, so the codec holds the credits
    nbytes = i % 4 >= 2 ? 8 + $urandom_range(55) : 8 + $urandom_range(111);
    what = $sformatf("pipe_source_limit, limit 1, %0d bytes back to back%s%s", nbytes,
                     i % 2 == 0 ? ", deleted" : "", i % 4 >= 2 ? ", next packet behind" : "");
    cuts = model_cut_count();
    pipe_gap_clear(src, vc);
    send(src, vc, new_packet(i % 2 == 0 ? sink : PIPE_LA_WHOLE, nbytes));
    if (i % 4 >= 2) send(src, vc, new_packet(i % 3 == 0 ? sink : PIPE_LA_WHOLE, 8 + $urandom_range(55)));
    expect_quiet(what);

    if (pipe_rx_gap[src][vc] > 1) begin
      $display("%s: words %0d cycles apart on the pins, not checked", what, pipe_rx_gap[src][vc]);
      continue;
    end
    checked++;
    if (model_cut_count() != cuts)
      sb.error($sformatf("%s: packet cut although its words crossed the pins back to back",
                         what));
  end
  if (checked < 20)
    sb.error($sformatf("pipe_source_limit, limit 1: only %0d of 28 rounds sent back to back",
                       checked));
  $display("PIPE SOURCE LIMIT 1: %0d rounds back to back", checked);
endtask

// ============================================================================
// pipe_bare_eep
// ============================================================================
// Owners of output VC 3 of port 6 are closed by the sink timer before any of
// their words has left, so each close sends an EEP alone. The packets that
// wait behind them come from lower and higher input ports, and the last one
// is sent after the closes, so an EEP alone can stand for several packets
// when it arrives. Once credits return, the packets left must arrive whole,
// and the SPILL counters name the inputs whose packets were closed.
task automatic pipe_bare_round(input int closed[$], input int whole, input string what);
  localparam int HELD  = 6;
  localparam int VC    = 3;
  localparam int LIMIT = 40;
  int eeps, cuts;
  longint released;

  port_ctl_h[HELD].starve[VC] = 1'b1;
  codec_restart(HELD, 32);
  eeps = tmo_eeps[HELD][VC];
  cuts = model_cut_count();

  // one close apart, so each packet is closed as owner in turn
  foreach (closed[i]) begin
    send(closed[i], VC, new_packet(PIPE_LA_WHOLE, 24 + 8 * i));
    repeat (LIMIT + TMO_BOUND + 24) @(posedge clk);
  end

  // the packet left becomes owner behind the owed EEPs, and the credits
  // return before its own sink timer can run out
  send(whole, VC, new_packet(PIPE_LA_WHOLE, 72));
  repeat (LIMIT / 2) @(posedge clk);
  released = longint'(tb_cycle);
  port_ctl_h[HELD].starve[VC] = 1'b0;
  expect_quiet(what);
  if (tmo_eep_after[HELD][VC] >= released)
    sb.error($sformatf("%s: a word left on <%0d,%0d> in cycle %0d ahead of an owed EEP", what,
                       HELD, VC, tmo_eep_after[HELD][VC]));

  if (tmo_eeps[HELD][VC] - eeps != closed.size())
    sb.error($sformatf("%s: %0d EEPs on <%0d,%0d> for %0d closed packets", what,
                       tmo_eeps[HELD][VC] - eeps, HELD, VC, closed.size()));
  tmo_check_cuts(what, cuts, closed.size());
  tmo_check_spills(what);
endtask

task automatic test_pipe_bare_eep();
  cfg_route(PIPE_LA_WHOLE, 1 << 6, MODE_SINGLE, 0);
  tmo_set(6, 0, 40);
  cfg_commit();
  pipe_bare_round('{9}, 2, "pipe_bare_eep, higher port closed");
  pipe_bare_round('{2}, 9, "pipe_bare_eep, lower port closed");
  pipe_bare_round('{8, 8}, 3, "pipe_bare_eep, two packets of one input closed");
  pipe_bare_round('{7, 4, 9}, 4, "pipe_bare_eep, the last input closed and whole");
  tmo_set(6, 0, 0);
  cfg_commit();
  codec_restart(6, 32);
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_pipe_test(input string name, output bit handled);
  handled = 1'b1;
  case (name)
    "pipe_short_contention":  test_pipe_short_contention();
    "pipe_deleted_straight":  test_pipe_deleted_straight();
    "pipe_deleted_heads":     test_pipe_deleted_heads();
    "pipe_stall_rate":        test_pipe_stall_rate();
    "pipe_credit_stream":     test_pipe_credit_stream();
    "pipe_inflight_cut":      test_pipe_inflight_cut();
    "pipe_last_credit":       test_pipe_last_credit();
    "pipe_flush_waiting":     test_pipe_flush_waiting();
    "pipe_repeated_close":    test_pipe_repeated_close();
    "pipe_many_closes":       test_pipe_many_closes();
    "pipe_bare_eep":          test_pipe_bare_eep();
    "pipe_spill_second_word": test_pipe_spill_second_word();
    "pipe_spill_interleaved": test_pipe_spill_interleaved();
    "pipe_source_limit":      test_pipe_source_limit();
    "pipe_spill_branches_late": test_pipe_spill_branches_late();
    "pipe_spill_port_down":   test_pipe_spill_port_down();
    "pipe_spill_forgotten":   test_pipe_spill_forgotten();
    "pipe_spill_dropped_tail": test_pipe_spill_dropped_tail();
    default:                  handled = 1'b0;
  endcase
endtask
