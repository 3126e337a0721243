// ============================================================================
// test_tmo.svh : timeout, spill, link state and reset tests
// ============================================================================

// Included in grm_tb_top.

import "DPI-C" function void model_set_timeout(int port, int src_stall, int sink_stall);
import "DPI-C" function void model_allow_cut(int port, int allow);
import "DPI-C" function void model_drop_input(int port);
import "DPI-C" function int model_spill_count(int port, int vc);
import "DPI-C" function int model_route_error_count(int port);
import "DPI-C" function int model_cut_count();
import "DPI-C" function void model_ecc_fatal(int port, int vc);
import "DPI-C" function int model_ecc_fatal_count(int port);

localparam int unsigned TMO_LIMIT       = 300;
localparam int unsigned TMO_BOUND       = 16;
localparam int unsigned TMO_CREDIT_MAX  = 16 + 112;
localparam int unsigned TMO_QUOTA       = 16;
localparam int          TMO_NOT_RELEASED = -1_000_000;

// ============================================================================
// Transmit and credit monitor
// ============================================================================
// Cycles are those of the words on the pins, so a release measured between
// two transmitted words carries the same pipeline delay at both ends.
longint tmo_data_cycle [NUM_PORTS][NUM_VCS];
longint tmo_head_cycle [NUM_PORTS][NUM_VCS];
int     tmo_heads      [NUM_PORTS][NUM_VCS];
longint tmo_eep_cycle  [NUM_PORTS][NUM_VCS];
longint tmo_eep_after  [NUM_PORTS][NUM_VCS];
int     tmo_eeps       [NUM_PORTS][NUM_VCS];
bit     tmo_open       [NUM_PORTS][NUM_VCS];
int     tmo_credits    [NUM_PORTS][NUM_VCS];
int     tmo_pulses     [NUM_PORTS][NUM_VCS];
bit     tmo_in_reset   [NUM_PORTS];
bit     tmo_was_up     [NUM_PORTS];
bit     tmo_was_ready  [NUM_PORTS];
longint tmo_last_rx    [NUM_PORTS];
bit     tmo_trace = 1'b0;

initial tmo_trace = $test$plusargs("tmo_trace");

initial foreach (tmo_in_reset[p]) tmo_in_reset[p] = 1'b1;

always @(posedge clk) begin
  for (int p = 1; p < NUM_PORTS; p++) begin
    bit up;
    up = link_up[p] === 1'b1 && port_ready[p] === 1'b1;

    // transmitted words
    if (tx_valid[p] === 1'b1) begin
      int v;
      v = int'(tx_vc[p]);
      if (!tmo_open[p][v]) begin
        tmo_heads[p][v]++;
        tmo_head_cycle[p][v] = longint'(tb_cycle);
      end
      tmo_open[p][v] = tx_flag[p] == '0;
      if (tx_flag[p][0] && tx_data[p][7:0] == CTRL_EEP) begin
        tmo_eeps[p][v]++;
        tmo_eep_cycle[p][v] = longint'(tb_cycle);
        tmo_eep_after[p][v] = tmo_data_cycle[p][v];
      end else begin
        tmo_data_cycle[p][v] = longint'(tb_cycle);
      end
    end

    // no receive credit from reset until the port is first ready, from the
    // second clock edge, before which the switch may not yet be reset
    if (rst_n !== 1'b1) tmo_in_reset[p] = 1'b1;
    if (tmo_in_reset[p] && tb_cycle != 0 && rx_credit[p] !== '0 && sb != null)
      sb.error($sformatf("port %0d: rx_credit %b before the port is ready after reset", p,
                         rx_credit[p]));
    if (rst_n === 1'b1 && port_ready[p] === 1'b1) tmo_in_reset[p] = 1'b0;

    // receive credits outstanding at the codec, which restart from zero
    if (!up || !tmo_was_up[p]) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        tmo_credits[p][v] = 0;
        tmo_pulses[p][v]  = 0;
      end
    end
    if (up) begin
      for (int v = 0; v < NUM_VCS; v++)
        if (rx_credit[p][v] === 1'b1) begin
          tmo_credits[p][v]++;
          tmo_pulses[p][v]++;
        end
      if (rx_valid[p] === 1'b1) tmo_credits[p][rx_vc[p]]--;
      for (int v = 0; v < NUM_VCS; v++)
        if (tmo_credits[p][v] > int'(TMO_CREDIT_MAX) && sb != null)
          sb.error($sformatf("port %0d VC %0d: %0d receive credits outstanding", p, v,
                             tmo_credits[p][v]));
    end
    if (tmo_trace && tmo_was_ready[p] && port_ready[p] !== 1'b1)
      $display("TRACE cycle %0d: port_ready[%0d] low, last word received in cycle %0d", tb_cycle,
               p, tmo_last_rx[p]);
    if (up && rx_valid[p] === 1'b1) tmo_last_rx[p] = longint'(tb_cycle);
    tmo_was_ready[p] = port_ready[p] === 1'b1;
    tmo_was_up[p] = up;
  end
end

// ============================================================================
// Helpers
// ============================================================================
task automatic tmo_set(input int port, input int unsigned src, input int unsigned sink);
  model_set_timeout(port, int'(src), int'(sink));
  apb_write(WIN_TIMEOUT + 16'(8 * port), src);
  apb_write(WIN_TIMEOUT + 16'(8 * port + 4), sink);
endtask

task automatic tmo_port_enable(input int port, input bit enable);
  void'(model_set_port_enable(port, int'(enable)));
  apb_write(WIN_PORT_CTRL + 16'(4 * port), 32'h0000_7000 | 32'(enable));
endtask

// Words first to first+count-1 of a packet, sent as one piece by the codec
function automatic grm_packet tmo_piece(grm_packet whole, int unsigned first,
                                        int unsigned count);
  grm_packet piece;
  piece = new();
  piece.bytes = whole.bytes;
  piece.end_marker = whole.end_marker;
  for (int unsigned w = first; w < first + count && w < whole.words.size(); w++)
    piece.words.push_back(whole.words[w]);
  return piece;
endfunction

task automatic tmo_wait_sent(input int port, input int unsigned timeout = 5000);
  for (int unsigned c = 0; c < timeout; c++) begin
    @(posedge clk);
    if (port_ctl(port).queued() == 0 && !port_ctl(port).busy) return;
  end
  sb.error($sformatf("codec of port %0d still sending after %0d cycles", port, timeout));
endtask

// Cycles from the last data word to the next owed EEP on <port,vc>, less the
// limit, or TMO_NOT_RELEASED
task automatic tmo_wait_eep(input int port, input int vc, input int eeps_before,
                            input int unsigned limit, output longint over);
  over = TMO_NOT_RELEASED;
  for (int unsigned c = 0; c < limit + 400; c++) begin
    @(posedge clk);
    if (tmo_eeps[port][vc] > eeps_before) begin
      over = tmo_eep_cycle[port][vc] - tmo_eep_after[port][vc] - longint'(limit);
      return;
    end
  end
endtask

task automatic tmo_wait_head(input int port, input int vc, input int heads_before,
                             input int unsigned timeout, output bit seen);
  seen = 1'b0;
  for (int unsigned c = 0; c < timeout; c++) begin
    @(posedge clk);
    if (tmo_heads[port][vc] > heads_before) begin
      seen = 1'b1;
      return;
    end
  end
endtask

function automatic void tmo_check_release(input string what, input longint over);
  if (over == TMO_NOT_RELEASED)
    sb.error($sformatf("%s: not released within the timeout plus 400 cycles", what));
  else if (over > TMO_BOUND)
    sb.error($sformatf("%s: released %0d cycles after the timeout, bound %0d", what, over,
                       TMO_BOUND));
  else if (over < -longint'(TMO_BOUND))
    sb.error($sformatf("%s: released %0d cycles before the timeout", what, -over));
endfunction

function automatic void tmo_check_cuts(input string what, input int previous, input int cuts);
  if (model_cut_count() - previous != cuts)
    sb.error($sformatf("%s: %0d branch(es) delivered cut, expected %0d", what,
                       model_cut_count() - previous, cuts));
endfunction

task automatic tmo_read_counter(input int index, output logic [31:0] value);
  apb_read(WIN_COUNTERS + 16'(4 * index), value);
endtask

task automatic tmo_check_spills(input string what);
  logic [31:0] value;
  for (int p = 1; p < NUM_PORTS; p++)
    for (int v = 0; v < NUM_VCS; v++) begin
      tmo_read_counter(320 + 8 * p + v, value);
      if (value != 32'(model_spill_count(p, v)))
        sb.error($sformatf("%s: spill counter of <%0d,%0d> reads %0d, expected %0d", what, p, v,
                           value, model_spill_count(p, v)));
    end
endtask

task automatic tmo_check_irq(input string what, input int bit_index, input bit expected);
  logic [31:0] value;
  apb_read(REG_IRQ_STATUS, value);
  if (value[bit_index] != expected)
    sb.error($sformatf("%s: IRQ_STATUS bit %0d is %0b, expected %0b", what, bit_index,
                       value[bit_index], expected));
endtask

// The codec of port q takes this many words per VC and then keeps them
task automatic tmo_clog(input int q, input int unsigned words);
  port_ctl(q).drain_pct = 0;
  codec_restart(q, words);
endtask

task automatic tmo_unclog(input int q);
  port_ctl(q).drain_pct = 100;
  for (int c = 0; c < 2000 && port_ctl(q).busy; c++) @(posedge clk);
endtask

// A fresh port announces at least the quota on every VC
task automatic tmo_check_fresh_credits(input int port, input string what,
                                       input int unsigned settle = 300);
  repeat (settle) @(posedge clk);
  for (int v = 0; v < NUM_VCS; v++)
    if (tmo_pulses[port][v] < int'(TMO_QUOTA))
      sb.error($sformatf("%s: port %0d VC %0d given %0d credits after coming up, expected %0d or more",
                         what, port, v, tmo_pulses[port][v], TMO_QUOTA));
endtask

task automatic tmo_wait_up(input int port, input int unsigned timeout, input string what);
  for (int unsigned c = 0; c < timeout; c++) begin
    @(posedge clk);
    if (link_up[port] === 1'b1 && port_ready[port] === 1'b1) return;
  end
  sb.error($sformatf("%s: port %0d not up after %0d cycles", what, port, timeout));
endtask

task automatic tmo_wait_ready(input int port, input bit level, input int unsigned timeout,
                              input string what);
  for (int unsigned c = 0; c < timeout; c++) begin
    @(posedge clk);
    if (port_ready[port] === level) return;
  end
  sb.error($sformatf("%s: port_ready[%0d] not %0b after %0d cycles", what, port, level, timeout));
endtask

// Table write and read back, started in the cycle the caller returns from
task automatic tmo_first_access(input int la, input int q, input string what);
  logic [31:0] data;
  cfg_route(la, 1 << q, MODE_SINGLE, 0);
  apb_read(WIN_ROUTE + 16'(4 * la), data);
  if (data != {22'd0, 10'(1 << q)})
    sb.error($sformatf("%s: ROUTE[%0d] reads 0x%08h after the first access", what, la, data));
endtask

task automatic tmo_check_status(input int port, input bit expected, input string what);
  logic [31:0] data;
  apb_read(REG_STATUS, data);
  if (data[port] != expected)
    sb.error($sformatf("%s: STATUS.port_up[%0d] is %0b, expected %0b", what, port, data[port],
                       expected));
endtask

// ============================================================================
// Stall scenarios, each returning the release time past the limit
// ============================================================================
// Source stall on unicast. The source stops after six words and sends the
// rest later, which is spilled, and the next packet of the VC is whole.
task automatic tmo_source_unicast(input bit deleted, output longint over);
  localparam int SRC = 1;
  localparam int VC  = 2;
  localparam int DST = 3;
  grm_packet pkt;
  int out_vc, eeps, cuts;

  tmo_set(SRC, TMO_LIMIT, 0);
  cfg_route(40 + DST, 1 << DST, MODE_SINGLE, 0);
  cfg_commit();
  out_vc = model_out_vc(SRC, VC, DST);
  eeps = tmo_eeps[DST][out_vc];
  cuts = model_cut_count();

  pkt = new_packet(deleted ? DST : 40 + DST, 100);
  send(SRC, VC, tmo_piece(pkt, 0, 6));
  tmo_wait_sent(SRC);
  tmo_wait_eep(DST, out_vc, eeps, TMO_LIMIT, over);
  tmo_check_release(deleted ? "source stall, unicast, deleted" : "source stall, unicast", over);

  send(SRC, VC, tmo_piece(pkt, 6, pkt.words.size() - 6));
  send(SRC, VC, new_packet(4, 40));
  expect_quiet("source stall, unicast");
  tmo_check_cuts("source stall, unicast", cuts, 1);
  tmo_set(SRC, 0, 0);
  cfg_commit();
endtask

// Source stall on a multicast whose deleting branch to port 6 ran out of
// credit. Both branches close, and the input VC goes on at once.
//
// The source stops after eight words. Six credits take the deleting branch
// to input word 6, so the last word sent can reach only the other branch.
// With fewer credits words would wait that no branch has received, and the
// source timer must not run.
task automatic tmo_source_mcast(input int unsigned sink_limit, output longint over);
  localparam int SRC  = 1;
  localparam int VC   = 4;
  localparam int FREE = 4;
  localparam int HELD = 6;
  grm_packet pkt;
  int free_vc, heads, eeps, cuts, next_vc;
  longint free_words;
  bit seen;

  cfg_route(50, (1 << FREE) | (1 << HELD), MODE_MCAST, 1 << HELD);
  tmo_set(SRC, TMO_LIMIT, 0);
  tmo_set(HELD, 0, sink_limit);
  cfg_commit();
  tmo_clog(HELD, 6);
  free_vc = model_out_vc(SRC, VC, FREE);
  next_vc = model_out_vc(SRC, VC, 5);
  eeps = tmo_eeps[FREE][free_vc];
  cuts = model_cut_count();
  free_words = port_ctl(FREE).words_on_vc[free_vc];

  pkt = new_packet(50, 120);
  send(SRC, VC, tmo_piece(pkt, 0, 8));
  tmo_wait_sent(SRC);
  tmo_wait_eep(FREE, free_vc, eeps, TMO_LIMIT, over);
  tmo_check_release($sformatf("source stall, multicast, sink limit %0d", sink_limit), over);

  // the timer runs only once every word sent has reached a branch
  repeat (2) @(posedge clk);
  if (port_ctl(FREE).words_on_vc[free_vc] - free_words != 9)
    sb.error($sformatf("source stall, multicast: %0d words before the EEP on port %0d, expected 8",
                       port_ctl(FREE).words_on_vc[free_vc] - free_words - 1, FREE));

  // the input VC no longer waits for the branch without credit
  heads = tmo_heads[5][next_vc];
  send(SRC, VC, tmo_piece(pkt, 8, pkt.words.size() - 8));
  send(SRC, VC, new_packet(5, 30));
  tmo_wait_head(5, next_vc, heads, 1000, seen);
  if (!seen) sb.error("source stall, multicast: next packet held behind the starved branch");

  // the closed output VC goes to a new owner after its owed EEP
  send(2, VC, new_packet(HELD, 40));
  repeat (100) @(posedge clk);
  tmo_unclog(HELD);
  expect_quiet("source stall, multicast");
  tmo_check_cuts("source stall, multicast", cuts, 2);
  codec_restart(HELD, 32);
  tmo_set(SRC, 0, 0);
  tmo_set(HELD, 0, 0);
  cfg_commit();
endtask

// Sink stall on port 6 after three words of a four-word packet. Release is
// seen as the next packet of the input VC leaving port 5.
task automatic tmo_sink(input bit mcast, output longint over);
  localparam int SRC  = 1;
  localparam int VC   = 3;
  localparam int HELD = 6;
  grm_packet pkt;
  int held_vc, next_vc, heads, cuts;
  longint received[NUM_PORTS];
  bit seen;
  string what;

  what = mcast ? "sink stall, multicast" : "sink stall, unicast";
  cfg_route(46, 1 << HELD, MODE_SINGLE, 0);
  cfg_route(51, (1 << 4) | (1 << HELD) | (1 << 7), MODE_MCAST, 1 << 7);
  tmo_set(HELD, 0, TMO_LIMIT);
  cfg_commit();
  tmo_clog(HELD, 3);
  held_vc = model_out_vc(SRC, VC, HELD);
  next_vc = model_out_vc(SRC, VC, 5);
  heads = tmo_heads[5][next_vc];
  cuts = model_cut_count();
  foreach (received[p]) received[p] = port_ctl(p).packets_received;

  pkt = new_packet(mcast ? 51 : 46, 30);
  send(SRC, VC, pkt);
  send(SRC, VC, new_packet(5, 30));
  tmo_wait_head(5, next_vc, heads, TMO_LIMIT + 400, seen);
  over = seen ? tmo_head_cycle[5][next_vc] - tmo_data_cycle[HELD][held_vc] - longint'(TMO_LIMIT)
              : TMO_NOT_RELEASED;
  tmo_check_release(what, over);

  // the other branches finished without waiting for the timer
  if (mcast)
    for (int q = 4; q <= 7; q += 3)
      if (port_ctl(q).packets_received == received[q])
        sb.error($sformatf("%s: branch to port %0d not complete", what, q));

  tmo_unclog(HELD);
  expect_quiet("sink stall");
  tmo_check_cuts(what, cuts, 1);
  codec_restart(HELD, 32);
  tmo_set(HELD, 0, 0);
  cfg_commit();
endtask

// ============================================================================
// source_stall
// ============================================================================
task automatic test_source_stall();
  longint over;
  int cuts;

  tmo_source_unicast(1'b0, over);
  tmo_source_unicast(1'b1, over);
  tmo_source_mcast(0, over);
  tmo_source_mcast(4 * TMO_LIMIT, over);

  // a source pausing for less than the limit is never cut
  begin
    grm_packet pkt;
    tmo_set(2, TMO_LIMIT, 0);
    cfg_commit();
    cuts = model_cut_count();
    pkt = new_packet(3, 200);
    for (int first = 0; first < pkt.words.size(); first += 5) begin
      send(2, 1, tmo_piece(pkt, first, 5));
      tmo_wait_sent(2);
      repeat (TMO_LIMIT / 2) @(posedge clk);
    end
    expect_quiet("source pausing below the limit");
    tmo_check_cuts("source pausing below the limit", cuts, 0);
  end

  tmo_check_spills("source_stall");
  tmo_check_irq("source_stall", IRQ_SPILL, 1'b1);
endtask

// ============================================================================
// sink_stall
// ============================================================================
task automatic test_sink_stall();
  longint over;
  int cuts;

  tmo_sink(1'b0, over);
  tmo_sink(1'b1, over);

  // A deleted tail past byte 0 needs two credits and the codec holds one. The
  // timer must run although a credit is on hand.
  tmo_set(7, 0, TMO_LIMIT);
  cfg_commit();
  tmo_clog(7, 1);
  cuts = model_cut_count();
  send(2, 0, new_packet(7, 12));
  send(2, 1, new_packet(7, 20));
  repeat (TMO_LIMIT + 400) @(posedge clk);
  tmo_unclog(7);
  expect_quiet("sink stall, deleted tail past byte 0");
  tmo_check_cuts("sink stall, deleted tail past byte 0", cuts, 2);
  codec_restart(7, 32);

  // a slow codec that keeps returning credit below the limit is never cut
  port_ctl(7).withhold_pct = 95;
  cuts = model_cut_count();
  for (int i = 0; i < 6; i++) send(3, i, new_packet(7, 60 + 8 * i));
  expect_quiet("sink stall, slow codec below the limit", 200000);
  tmo_check_cuts("sink stall, slow codec below the limit", cuts, 0);
  port_ctl(7).withhold_pct = 0;
  tmo_set(7, 0, 0);
  cfg_commit();

  tmo_check_spills("sink_stall");
  tmo_check_irq("sink_stall", IRQ_SPILL, 1'b1);
endtask

// ============================================================================
// owed_eep
// ============================================================================
// Packet A stalls on port 6, whose codec then returns one credit at a time.
// Packet B from another input waits for the same output VC. The owed EEP
// must take the first credit and B the following ones, with no overrun.
task automatic test_owed_eep();
  localparam int HELD = 6;

  cfg_route(46, 1 << HELD, MODE_SINGLE, 0);
  tmo_set(HELD, 0, TMO_LIMIT);
  cfg_commit();

  for (int round = 0; round < 4; round++) begin
    grm_packet first, second;
    int out_vc, cuts, eeps;
    longint stall_start;

    out_vc = model_out_vc(1, round, HELD);
    cuts = model_cut_count();
    eeps = tmo_eeps[HELD][out_vc];
    tmo_clog(HELD, 1);
    // Sizes are whole words, because a deleted tail past byte 0 needs two
    // credits at once and a one-credit codec would rightly have it cut.
    first = new_packet(round % 2 == 0 ? 46 : HELD, 40 + 8 * round);
    second = new_packet(round % 2 == 0 ? HELD : 46, 48 + 8 * round);
    send(1, round, first);
    tmo_wait_sent(1);
    send(2, round, second);
    stall_start = longint'(tb_cycle);

    // B's own sink timer starts when A is released, so credits come back
    // well before B could time out
    while (longint'(tb_cycle) < stall_start + TMO_LIMIT + 60) @(posedge clk);
    tmo_unclog(HELD);
    expect_quiet($sformatf("owed_eep round %0d", round));
    tmo_check_cuts($sformatf("owed_eep round %0d", round), cuts, 1);
    if (tmo_eeps[HELD][out_vc] == eeps)
      sb.error($sformatf("owed_eep round %0d: no owed EEP on <%0d,%0d>", round, HELD, out_vc));
    codec_restart(HELD, 32);
  end
  tmo_set(HELD, 0, 0);
  cfg_commit();
  tmo_check_spills("owed_eep");
endtask

// ============================================================================
// sink_tail_race
// ============================================================================
// The tail of a unicast waits on port 6 for its last credit, which arrives
// one cycle later in each round, from well before the sink limit to well
// after it. Around the expiry the tail and the close meet, and either may
// win. A packet that left whole owes no EEP, and the next packet of the input
// VC, which takes the same output VC, is never cut.
task automatic test_sink_tail_race();
  localparam int SRC   = 1;
  localparam int VC    = 5;
  localparam int HELD  = 6;
  localparam int LIMIT = 64;
  localparam int FIRST = -16;
  localparam int LAST  = 8;
  grm_port_ctl held_ctl;
  int out_vc, whole, cut;

  held_ctl = port_ctl(HELD);
  cfg_route(46, 1 << HELD, MODE_SINGLE, 0);
  tmo_set(HELD, 0, LIMIT);
  cfg_commit();
  out_vc = model_out_vc(SRC, VC, HELD);
  whole = 0;
  cut = 0;

  for (int offset = FIRST; offset <= LAST; offset++) begin
    grm_packet pkt;
    int cuts, eeps, held;
    longint words, stall_start;
    string what;

    what = $sformatf("sink_tail_race, credit %0d cycles past the limit", offset);
    pkt = new_packet(46, 40);
    held = pkt.words.size() - 1;
    tmo_clog(HELD, held);
    held_ctl.rx_log.delete();
    held_ctl.log_rx = 1'b1;
    cuts = model_cut_count();
    eeps = tmo_eeps[HELD][out_vc];
    words = port_ctl(HELD).words_on_vc[out_vc];

    // stall from the last word that had a credit
    send(SRC, VC, pkt);
    send(SRC, VC, new_packet(46, 24));
    for (int c = 0; c < 2000 && port_ctl(HELD).words_on_vc[out_vc] - words < held; c++)
      @(posedge clk);
    stall_start = longint'(tb_cycle);
    while (longint'(tb_cycle) < stall_start + LIMIT + offset) @(posedge clk);
    held_ctl.depth[out_vc] = held_ctl.depth[out_vc] + 1;

    // credit comes back before the next packet could stall to its limit
    repeat (24) @(posedge clk);
    tmo_unclog(HELD);
    expect_quiet(what);

    // a cut branch ends with its one EEP, and a whole packet owes none
    cuts = model_cut_count() - cuts;
    eeps = tmo_eeps[HELD][out_vc] - eeps;
    if (cuts > 1) sb.error($sformatf("%s: %0d packets cut, expected at most one", what, cuts));
    if (eeps != cuts)
      sb.error($sformatf("%s: %0d EEPs on <%0d,%0d> for %0d cut packets", what, eeps, HELD,
                         out_vc, cuts));

    // The model takes an EEP alone as the next packet cut before its first
    // word, so the order of the two deliveries is checked here.
    begin
      grm_packet delivered[$];
      foreach (held_ctl.rx_log[k])
        if (held_ctl.rx_log[k].vc == out_vc) delivered.push_back(held_ctl.rx_log[k]);
      if (delivered.size() != 2)
        sb.error($sformatf("%s: %0d deliveries on <%0d,%0d>, expected 2", what,
                           delivered.size(), HELD, out_vc));
      else if (delivered[1].end_marker != CTRL_EOP)
        sb.error($sformatf("%s: next packet on <%0d,%0d> cut after %0d bytes", what, HELD,
                           out_vc, delivered[1].bytes.size()));
    end
    held_ctl.log_rx = 1'b0;
    if (cuts == 0) whole++;
    else cut++;
  end

  // the rounds must reach both sides of the expiry
  if (whole == 0 || cut == 0)
    sb.error($sformatf("sink_tail_race: %0d rounds whole and %0d cut, expected both", whole,
                       cut));
  $display("SINK TAIL RACE: %0d rounds whole, %0d cut", whole, cut);
  codec_restart(HELD, 32);
  tmo_set(HELD, 0, 0);
  cfg_commit();
  tmo_check_spills("sink_tail_race");
endtask

// ============================================================================
// release
// ============================================================================
task automatic test_release();
  longint over[4];
  string   names[4] = '{"source unicast", "source multicast", "sink unicast", "sink multicast"};

  // every figure is printed, so the run goes on past a missed one
  sb.max_errors = 1000;
  tmo_source_unicast(1'b0, over[0]);
  tmo_source_mcast(0, over[1]);
  tmo_sink(1'b0, over[2]);
  tmo_sink(1'b1, over[3]);
  foreach (over[i])
    if (over[i] == TMO_NOT_RELEASED)
      $display("RELEASE %s: not released, target %0d cycles", names[i], TMO_BOUND);
    else
      $display("RELEASE %s: %0d cycles after the timeout, target %0d", names[i], over[i],
               TMO_BOUND);
endtask

// ============================================================================
// route_errors
// ============================================================================
task automatic test_route_errors();
  logic [31:0] value;
  route_entry_t [NUM_LOG_ADDRS-1:0] upset;

  apb_write(REG_IRQ_MASK, 32'h0000_0018);
  cfg_route(60, 1 << 5, MODE_SINGLE, 0);
  cfg_route(61, (1 << 4) | (1 << 7), MODE_MCAST, 0);
  cfg_route(62, (1 << 4) | (1 << 7), MODE_GAR, 0);
  cfg_commit();
  tmo_check_irq("route_errors, before", IRQ_ROUTE, 1'b0);
  if (irq !== 1'b0) sb.error("route_errors: irq high before any error");

  // invalid path addresses from every link port
  for (int address = 10; address < 32; address++)
    send(1 + address % (NUM_PORTS - 1), address % NUM_VCS, new_packet(address, 9 + address));
  expect_quiet("invalid path addresses");

  // empty port set in the entry
  for (int p = 1; p < NUM_PORTS; p++) send(p, 3, new_packet(200, 30));
  expect_quiet("invalid route entry");

  // bad parity on a live entry, held until the packet is gone
  // The table checker flags the upset itself and keeps firing after the
  // entry is committed again, so it stays off for the rest of the test.
  upset = dut.u_cfg.u_tables.live_route;
  upset[60].parity = !upset[60].parity;
  @(negedge clk);
  $assertoff(0, dut.u_cfg.u_cfg_chk);
  force dut.u_cfg.u_tables.live_route = upset;
  void'(model_set_route(60, 0, int'(MODE_SINGLE), 0));
  model_commit();
  send(3, 2, new_packet(60, 25));
  expect_quiet("route entry with bad parity");
  repeat (50) @(posedge clk);
  @(negedge clk);
  release dut.u_cfg.u_tables.live_route;
  cfg_route(60, 1 << 5, MODE_SINGLE, 0);
  cfg_commit();
  for (int c = 0; c < 100 && ^dut.u_cfg.u_tables.live_route[60] != 1'b0; c++) @(posedge clk);
  if (^dut.u_cfg.u_tables.live_route[60] != 1'b0)
    sb.error("route_errors: ROUTE[60] still has bad parity after its commit");
  send(3, 2, new_packet(60, 25));
  expect_quiet("route entry rewritten");

  // no VC of the packet's VN on a required port
  cfg_vn(7, 5, 0, 1'b0);
  cfg_commit();
  send(2, 5, new_packet(7, 20));
  send(2, 5, new_packet(61, 20));
  send(2, 5, new_packet(62, 20));
  expect_quiet("no output VC in the VN");

  // unmapped input VC and a destination port disabled
  cfg_vn(3, 6, 0, 1'b0);
  tmo_port_enable(8, 1'b0);
  cfg_commit();
  send(3, 6, new_packet(5, 20));
  send(4, 1, new_packet(8, 20));
  expect_quiet("unmapped input and port disabled");
  cfg_vn(7, 5, 5, 1'b1);
  cfg_vn(3, 6, 6, 1'b1);
  tmo_port_enable(8, 1'b1);
  cfg_commit();
  tmo_wait_up(8, 1000, "route_errors");

  for (int p = 1; p < NUM_PORTS; p++) begin
    tmo_read_counter(404 + 6 * p, value);
    if (value != 32'(model_route_error_count(p)))
      sb.error($sformatf("routing error counter of port %0d reads %0d, expected %0d", p, value,
                         model_route_error_count(p)));
  end
  tmo_check_spills("route_errors");
  tmo_check_irq("route_errors", IRQ_ROUTE, 1'b1);
  tmo_check_irq("route_errors", IRQ_SPILL, 1'b1);
  if (irq !== 1'b1) sb.error("route_errors: irq low with the routing interrupt enabled");
  apb_write(REG_IRQ_STATUS, 32'h0000_0018);
  tmo_check_irq("route_errors, cleared", IRQ_ROUTE, 1'b0);
  if (irq !== 1'b0) sb.error("route_errors: irq high after clearing");
endtask

// ============================================================================
// link_state
// ============================================================================
task automatic test_link_state();
  cfg_route(43, 1 << 3, MODE_SINGLE, 0);
  cfg_commit();

  // input side, two packets cut in the middle
  send(1, 0, new_packet(2, 400));
  send(1, 1, new_packet(43, 400));
  for (int c = 0; c < 2000 && port_ctl(1).words_sent < 30; c++) @(posedge clk);
  port_ctl(1).link_req = 1'b0;
  repeat (60) @(posedge clk);
  tmo_check_status(1, 1'b0, "link down, input side");
  send(1, 0, new_packet(2, 33));
  send(1, 1, new_packet(43, 17));
  port_ctl(1).link_req = 1'b1;
  tmo_wait_up(1, 1000, "link up, input side");
  tmo_first_access(90, 2, "link up, input side");
  tmo_check_fresh_credits(1, "link up, input side");
  expect_quiet("link down, input side");

  // output side, the branch is closed and the rest dropped
  port_ctl(5).drain_pct = 10;
  codec_restart(5, 4);
  send(4, 2, new_packet(5, 600));
  for (int c = 0; c < 4000 && port_ctl(5).words_received < 6; c++) @(posedge clk);
  port_ctl(5).link_req = 1'b0;
  repeat (40) @(posedge clk);
  tmo_check_status(5, 1'b0, "link down, output side");
  port_ctl(5).drain_pct = 100;
  port_ctl(5).link_req = 1'b1;
  tmo_wait_up(5, 1000, "link up, output side");
  send(4, 2, new_packet(5, 64));
  send(6, 0, new_packet(5, 50));
  tmo_first_access(91, 5, "link up, output side");
  expect_quiet("link down, output side");
  tmo_check_status(5, 1'b1, "link up, output side");
endtask

// ============================================================================
// port_disable
// ============================================================================
task automatic test_port_disable();
  logic [31:0] data;

  cfg_route(43, 1 << 3, MODE_SINGLE, 0);
  cfg_commit();

  // input side
  send(1, 0, new_packet(3, 400));
  send(1, 1, new_packet(43, 400));
  for (int c = 0; c < 2000 && port_ctl(1).words_sent < 30; c++) @(posedge clk);
  tmo_port_enable(1, 1'b0);
  cfg_commit();
  tmo_wait_ready(1, 1'b0, 20, "disable, input side");
  tmo_check_status(1, 1'b0, "disable, input side");
  apb_read(WIN_PORT_CTRL + 16'(4 * 1), data);
  if (data != 32'h0000_7000) sb.error($sformatf("PORT_CTRL[1] reads 0x%08h while disabled", data));
  repeat (100) @(posedge clk);
  send(1, 0, new_packet(3, 33));
  send(1, 1, new_packet(43, 17));
  tmo_port_enable(1, 1'b1);
  cfg_commit();
  tmo_wait_ready(1, 1'b1, 1000, "enable, input side");
  tmo_first_access(92, 3, "enable, input side");
  tmo_check_fresh_credits(1, "enable, input side");
  expect_quiet("disable, input side");

  // output side, and the route to the port kept over the disable
  port_ctl(5).drain_pct = 10;
  codec_restart(5, 4);
  cfg_route(45, 1 << 5, MODE_SINGLE, 0);
  cfg_commit();
  send(4, 2, new_packet(45, 600));
  for (int c = 0; c < 4000 && port_ctl(5).words_received < 6; c++) @(posedge clk);
  tmo_port_enable(5, 1'b0);
  cfg_commit();
  tmo_wait_ready(5, 1'b0, 20, "disable, output side");
  repeat (60) @(posedge clk);
  port_ctl(5).drain_pct = 100;
  tmo_port_enable(5, 1'b1);
  cfg_commit();
  tmo_wait_ready(5, 1'b1, 1000, "enable, output side");
  send(4, 2, new_packet(45, 64));
  send(6, 0, new_packet(5, 50));
  tmo_first_access(93, 5, "enable, output side");
  expect_quiet("disable, output side");
endtask

// ============================================================================
// integrity_flush
// ============================================================================
task automatic test_integrity_flush();
  localparam int PORT = 2;
  logic [31:0] data;

  apb_read(REG_ERROR, data);
  if (data[ERR_INTEGRITY]) sb.error("integrity_flush: ERROR.INTEGRITY set before the fault");

  // A wormhole of the port left open by the flush is released by its timer
  tmo_set(PORT, 1000, 0);
  cfg_commit();

  // Traffic into and out of the port. Ports 3 and 4 hold back their credits,
  // so that words with links still to be read wait in the buffer.
  for (int v = 0; v < NUM_VCS; v++) begin
    port_ctl(3).starve[v] = 1'b1;
    port_ctl(4).starve[v] = 1'b1;
  end
  codec_restart(3, 32);
  codec_restart(4, 32);
  for (int i = 0; i < 6; i++) begin
    send(PORT, i, new_packet(3 + i % 2, 300));
    send(5, i, new_packet(PORT, 200));
  end
  for (int c = 0; c < 4000 && port_ctl(PORT).words_sent < 100; c++) @(posedge clk);

  // Packets of the port in flight may now be lost or cut, and packets to it
  // may be spilled at a lookup made during the flush, so the model forgets
  // both once the flush is over.
  model_allow_cut(PORT, 1);
  @(negedge clk);
  for (int unsigned address = 0; address < BUF_WORDS; address++)
    dut.g_port[PORT].u_ibuf.u_lists.u_link_ram.flip_bit(address, 3);
  for (int v = 0; v < NUM_VCS; v++) begin
    port_ctl(3).starve[v] = 1'b0;
    port_ctl(4).starve[v] = 1'b0;
  end
  tmo_wait_ready(PORT, 1'b0, 400, "integrity_flush");
  tmo_wait_ready(PORT, 1'b1, 5000, "integrity_flush");
  apb_read(REG_ERROR, data);
  if (!data[ERR_INTEGRITY]) sb.error("integrity_flush: ERROR.INTEGRITY not set");
  apb_write(REG_ERROR, 32'(1) << ERR_INTEGRITY);
  apb_read(REG_ERROR, data);
  if (data[ERR_INTEGRITY]) sb.error("integrity_flush: ERROR.INTEGRITY not cleared");
  tmo_check_irq("integrity_flush", IRQ_ERROR, 1'b1);
  tmo_check_fresh_credits(PORT, "integrity_flush");

  wait_quiet(20000);
  repeat (2000) @(posedge clk);
  model_drop_input(PORT);
  model_drop_input(5);
  model_allow_cut(PORT, 0);
  tmo_set(PORT, 0, 0);
  cfg_commit();

  // the rebuilt buffer carries traffic both ways
  for (int i = 0; i < 8; i++) begin
    send(PORT, i, new_packet(3 + i % 3, 20 + 30 * i));
    send(6, i, new_packet(PORT, 20 + 25 * i));
  end
  expect_quiet("after the flush");
endtask

// ============================================================================
// reset_alone
// ============================================================================
task automatic test_reset_alone();
  for (int round = 0; round < 3; round++) begin
    for (int i = 0; i < 200; i++)
      send(1 + $urandom_range(NUM_PORTS - 2), $urandom_range(NUM_VCS - 1),
           new_packet(1 + $urandom_range(NUM_PORTS - 2), 1 + $urandom_range(200)));
    repeat (300 + 100 * round) @(posedge clk);

    // rst_n alone, link_up held high
    fork
      begin
        @(negedge rst_n);
        while (rst_n === 1'b0) begin
          @(posedge clk);
          if (port_ready !== '0) sb.error($sformatf("port_ready %b in reset", port_ready));
          if (link_up !== '1) sb.error("link_up fell during the reset");
        end
      end
    join_none
    tb_reset(4 + round);
    tmo_first_access(94, 2, $sformatf("reset %0d", round));
    wait_ports_ready();
    for (int p = 1; p < NUM_PORTS; p++)
      tmo_check_fresh_credits(p, $sformatf("reset %0d", round), p == 1 ? 300 : 0);
    expect_quiet($sformatf("reset %0d", round), 200000);
  end
endtask

// ============================================================================
// ecc_uncorrectable
// ============================================================================
// Words of a unicast wait in the input buffer while the sink holds its
// credits, and two of them get a double-bit error. The branch ends with EEP
// at the first of them, both reads count as uncorrectable and the packet
// counts once as spilled. A second packet has one bad word, and a third on
// the same VC is whole.
localparam int unsigned ECC_LA   = 90;
localparam int unsigned ECC_IN   = 3;
localparam int unsigned ECC_VC   = 2;
localparam int unsigned ECC_OUT  = 6;

task automatic ecc_upset(input int unsigned bad_words, input string what);
  logic [BUF_ADDR_W-1:0] address[2];
  int unsigned bits[2] = '{9, 40};

  tmo_clog(ECC_OUT, 2);
  send(ECC_IN, ECC_VC, new_packet(ECC_LA, 90));
  repeat (300) @(posedge clk);
  if (!dut.g_port[ECC_IN].u_ibuf.ibuf_xsch_win[ECC_VC][0].valid ||
      !dut.g_port[ECC_IN].u_ibuf.ibuf_xsch_win[ECC_VC][1].valid) begin
    sb.error($sformatf("%s: no words waiting in the input buffer", what));
    return;
  end

  @(negedge clk);
  address[0] = dut.g_port[ECC_IN].u_ibuf.ibuf_xsch_win[ECC_VC][0].desc.addr;
  address[1] = dut.g_port[ECC_IN].u_ibuf.ibuf_xsch_win[ECC_VC][1].desc.addr;
  for (int unsigned w = 0; w < bad_words; w++) begin
    foreach (bits[b]) begin
      if (address[w][0]) dut.g_port[ECC_IN].u_ibuf.g_bank[1].u_ram.flip_bit(address[w] >> 1, bits[b]);
      else dut.g_port[ECC_IN].u_ibuf.g_bank[0].u_ram.flip_bit(address[w] >> 1, bits[b]);
    end
    model_ecc_fatal(ECC_IN, ECC_VC);
  end
  tmo_unclog(ECC_OUT);
  expect_quiet(what);
  codec_restart(ECC_OUT, 32);
endtask

task automatic test_ecc_uncorrectable();
  logic [31:0] value;
  int cuts;

  cfg_route(ECC_LA, 1 << ECC_OUT, MODE_SINGLE, 0);
  cfg_commit();
  cuts = model_cut_count();

  ecc_upset(2, "two bad words");
  ecc_upset(1, "one bad word");
  send(ECC_IN, ECC_VC, new_packet(ECC_LA, 90));
  expect_quiet("whole packet after the bad words");
  tmo_check_cuts("ecc_uncorrectable", cuts, 2);

  for (int p = 1; p < NUM_PORTS; p++) begin
    tmo_read_counter(403 + 6 * p, value);
    if (value != 32'(model_ecc_fatal_count(p)))
      sb.error($sformatf("uncorrectable ECC counter of port %0d reads %0d, expected %0d", p,
                         value, model_ecc_fatal_count(p)));
  end
  tmo_check_spills("ecc_uncorrectable");
  tmo_check_irq("ecc_uncorrectable", IRQ_ECC, 1'b1);
  tmo_check_irq("ecc_uncorrectable", IRQ_SPILL, 1'b1);
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_tmo_test(input string name, output bit handled);
  handled = 1'b1;
  case (name)
    "source_stall":    test_source_stall();
    "sink_stall":      test_sink_stall();
    "owed_eep":        test_owed_eep();
    "sink_tail_race":  test_sink_tail_race();
    "release":         test_release();
    "route_errors":    test_route_errors();
    "link_state":      test_link_state();
    "port_disable":    test_port_disable();
    "integrity_flush": test_integrity_flush();
    "reset_alone":     test_reset_alone();
    "ecc_uncorrectable": test_ecc_uncorrectable();
    default:           handled = 1'b0;
  endcase
endtask
