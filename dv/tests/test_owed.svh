// ============================================================================
// test_owed.svh : sink-stall close of an owed second word
// ============================================================================

// Included in grm_tb_top.

// <1,1> sends a 9-byte packet to port 1, whose codec holds one credit on
// VC 1. The first output word of the deleted tail takes that credit, the
// second is owed and the tail releases output VC <1,1>, which a packet of
// <2,1> then takes. Only the 9-byte packet's branch may be closed when the
// sink limit of port 1 expires for the owed word.
localparam int OWED_SINK   = 1;
localparam int OWED_RIVAL  = 2;
localparam int OWED_VC     = 1;
localparam int OWED_RETURN = 8;

// The owed word's sink timer runs from before its first word is on the pins,
// and a stalled wormhole is released within the limit plus 16 cycles of the
// run's start (section Timers), so the close has come by then. The spill of
// the owed word is counted only when its EEP is sent, which needs a credit.
localparam int OWED_RELEASE = 16;

// A head on a free output VC is granted before its first word out, which the
// latency table places within 9 cycles of the head on the receive pins.
localparam int OWED_GRANT_BOUND = 9;

// ============================================================================
// Pin monitor
// ============================================================================
// Cycles are those of the edge that samples the pin. The credits the switch
// holds on VC 1 of a port are the pulses on tx_credit less the words on the
// transmit pins since the port came up.
bit     owed_armed = 1'b0;
int     owed_credits   [NUM_PORTS];
longint owed_rx_at     [NUM_PORTS][$];
longint owed_tx_at     [NUM_PORTS][$];
word_t  owed_tx_word   [NUM_PORTS][$];
int     owed_tx_held   [NUM_PORTS][$];
longint owed_credit_at [NUM_PORTS][$];
longint owed_irq_at = -1;

always @(posedge clk) begin
  for (int p = 1; p < NUM_PORTS; p++) begin
    if (link_up[p] !== 1'b1 || port_ready[p] !== 1'b1) begin
      owed_credits[p] = 0;
    end else begin
      if (tx_valid[p] === 1'b1 && int'(tx_vc[p]) == OWED_VC) begin
        if (owed_armed) begin
          owed_tx_at[p].push_back(longint'(tb_cycle));
          owed_tx_word[p].push_back({tx_flag[p], tx_data[p]});
          owed_tx_held[p].push_back(owed_credits[p]);
        end
        owed_credits[p]--;
      end
      if (tx_credit[p][OWED_VC] === 1'b1) begin
        owed_credits[p]++;
        if (owed_armed) owed_credit_at[p].push_back(longint'(tb_cycle));
      end
      if (owed_armed && rx_valid[p] === 1'b1 && int'(rx_vc[p]) == OWED_VC)
        owed_rx_at[p].push_back(longint'(tb_cycle));
    end
  end
  if (owed_armed && owed_irq_at < 0 && irq === 1'b1) owed_irq_at = longint'(tb_cycle);
end

function automatic void owed_arm();
  for (int p = 0; p < NUM_PORTS; p++) begin
    owed_rx_at[p].delete();
    owed_tx_at[p].delete();
    owed_tx_word[p].delete();
    owed_tx_held[p].delete();
    owed_credit_at[p].delete();
  end
  owed_irq_at = -1;
  owed_armed = 1'b1;
endfunction

// ============================================================================
// Helpers
// ============================================================================
// The sink limit of port 1 alone, the spill flag on irq, and one credit on
// every VC of port 1
task automatic owed_setup(input int unsigned limit);
  grm_port_ctl sink_ctl, rival_ctl;
  sink_ctl = port_ctl(OWED_SINK);
  rival_ctl = port_ctl(OWED_RIVAL);
  tmo_set(OWED_SINK, 0, limit);
  cfg_commit();
  apb_write(REG_IRQ_STATUS, 1 << IRQ_SPILL);
  apb_write(REG_IRQ_MASK, 1 << IRQ_SPILL);
  sink_ctl.pace = 1'b0;
  rival_ctl.pace = 1'b0;
  tmo_clog(OWED_SINK, 1);
  sink_ctl.rx_log.delete();
  sink_ctl.log_rx = 1'b1;
endtask

function automatic int owed_count_until(input longint at[$], input longint cycle);
  int n;
  n = 0;
  foreach (at[i]) if (at[i] <= cycle) n++;
  return n;
endfunction

task automatic owed_wait_out(input int port, input int count, input int unsigned timeout);
  for (int unsigned c = 0; c < timeout && owed_tx_at[port].size() < count; c++) @(negedge clk);
endtask

// Cycle by which the close of the owed word has come, or -1 without a word out
function automatic longint owed_close_by(input int unsigned limit);
  if (owed_tx_at[OWED_SINK].size() == 0) return -1;
  return owed_tx_at[OWED_SINK][0] + longint'(limit) + OWED_RELEASE;
endfunction

task automatic owed_wait_close(input int unsigned limit);
  for (int c = 0; c < 400 && owed_tx_at[OWED_SINK].size() == 0; c++) @(negedge clk);
  while (owed_close_by(limit) >= 0 && longint'(tb_cycle) < owed_close_by(limit)) @(negedge clk);
endtask

// The short packet's words in and out up to the close. Its tail must have
// left its first output word with the last credit and owe the second, and
// the rival packet must have come in early enough to be granted before the
// expiry, and after that word when it must find the output VC released. The
// expiry cannot come before the limit has passed from the short tail's
// arrival. Returns 0 when the case was not reached.
function automatic bit owed_check_stage(input string what, input grm_packet short_pkt,
                                        input int rival_words, input int unsigned limit,
                                        input bit rival_after_out);
  longint short_tail, first_out, rival_in, close_by;
  word_t want;

  close_by = owed_close_by(limit);
  if (close_by < 0) begin
    sb.error($sformatf("%s: no word of the short packet out", what));
    return 1'b0;
  end
  if (owed_count_until(owed_rx_at[OWED_SINK], close_by) < 2 ||
      owed_count_until(owed_rx_at[OWED_RIVAL], close_by) < rival_words) begin
    sb.error($sformatf("%s: %0d short and %0d rival words in and %0d words out before the close in cycle %0d",
                       what, owed_count_until(owed_rx_at[OWED_SINK], close_by),
                       owed_count_until(owed_rx_at[OWED_RIVAL], close_by),
                       owed_tx_at[OWED_SINK].size(), close_by));
    return 1'b0;
  end
  short_tail = owed_rx_at[OWED_SINK][1];
  first_out = owed_tx_at[OWED_SINK][0];
  rival_in = owed_rx_at[OWED_RIVAL][0];
  $display("OWED %s: short packet in at cycles %0d and %0d, first word out %0d, rival head in %0d, closed by %0d",
           what, owed_rx_at[OWED_SINK][0], short_tail, first_out, rival_in, close_by);

  want = '0;
  for (int k = 0; k < BYTES_W; k++) want.data[8*k+:8] = short_pkt.bytes[k+1];
  if (owed_tx_word[OWED_SINK][0] !== want) begin
    sb.error($sformatf("%s: first word on <%0d,%0d> is %h, not the short packet's first output word",
                       what, OWED_SINK, OWED_VC, owed_tx_word[OWED_SINK][0]));
    return 1'b0;
  end
  if (owed_tx_held[OWED_SINK][0] != 1) begin
    sb.error($sformatf("%s: switch held %0d credits on <%0d,%0d> for the first output word, expected 1",
                       what, owed_tx_held[OWED_SINK][0], OWED_SINK, OWED_VC));
    return 1'b0;
  end
  if (owed_count_until(owed_tx_at[OWED_SINK], close_by) != 1 ||
      owed_count_until(owed_credit_at[OWED_SINK], close_by) != 0) begin
    sb.error($sformatf("%s: second word not owed at the close (%0d words out, %0d credits given)",
                       what, owed_count_until(owed_tx_at[OWED_SINK], close_by),
                       owed_count_until(owed_credit_at[OWED_SINK], close_by)));
    return 1'b0;
  end
  if ((rival_after_out && rival_in <= first_out) ||
      rival_in + OWED_GRANT_BOUND > short_tail + longint'(limit)) begin
    sb.error($sformatf("%s: rival head in at cycle %0d, expected %sby %0d", what, rival_in,
                       rival_after_out ? $sformatf("after %0d and ", first_out) : "",
                       short_tail + longint'(limit) - OWED_GRANT_BOUND));
    return 1'b0;
  end
  return 1'b1;
endfunction

// After the run the short packet is cut once in place of its second word,
// the rival and the later packets arrive whole, and nothing else is cut
task automatic owed_check_end(input string what, input grm_packet short_pkt,
                              input grm_packet whole[$], input int cuts, input int eeps,
                              input int spills);
  grm_port_ctl ctl;
  ctl = port_ctl(OWED_SINK);

  pipe_check_cut(what, OWED_SINK, OWED_VC, short_pkt, 1'b1, 2);
  if (owed_tx_word[OWED_SINK].size() < 2 || owed_tx_word[OWED_SINK][1].flag != '1 ||
      owed_tx_word[OWED_SINK][1].data[7:0] != CTRL_EEP)
    sb.error($sformatf("%s: second word on <%0d,%0d> is not the owed EEP", what, OWED_SINK,
                       OWED_VC));
  if (model_cut_count() - cuts != 1)
    sb.error($sformatf("%s: %0d branches cut, expected 1", what, model_cut_count() - cuts));
  if (tmo_eeps[OWED_SINK][OWED_VC] - eeps != 1)
    sb.error($sformatf("%s: %0d EEP words on <%0d,%0d>, expected 1", what,
                       tmo_eeps[OWED_SINK][OWED_VC] - eeps, OWED_SINK, OWED_VC));
  if (owed_irq_at < 0)
    sb.error($sformatf("%s: spill never flagged on irq", what));
  if (model_spill_count(OWED_SINK, OWED_VC) - spills != 1)
    sb.error($sformatf("%s: model counts %0d spilled packets on <%0d,%0d>, expected 1", what,
                       model_spill_count(OWED_SINK, OWED_VC) - spills, OWED_SINK, OWED_VC));
  foreach (whole[i]) begin
    grm_packet got;
    got = find_received(ctl, whole[i], 1'b1);
    if (got == null || got.end_marker != CTRL_EOP)
      sb.error($sformatf("%s: %0d-byte packet from <%0d,%0d> did not arrive whole", what,
                         whole[i].bytes.size(), whole[i].port, whole[i].vc));
    else
      $display("OWED %s: %0d-byte packet from <%0d,%0d> out whole in cycles %0d to %0d", what,
               whole[i].bytes.size(), whole[i].port, whole[i].vc, got.first_cycle,
               got.last_cycle);
  end
  ctl.log_rx = 1'b0;
endtask

// ============================================================================
// sink_owed_second_next
// ============================================================================
// <2,1> holds an open packet to port 2, whose codec gives two credits on VC 1
// and no more. Its 20-byte packet to port 1 comes in after the short tail's
// first word out, so its next connection is granted <1,1> before the expiry.
// A 300-byte packet of <1,1> follows the expiry, port 1 gets its credits back
// 8 cycles after the close has come and port 2 200 cycles later.
task automatic test_sink_owed_second_next();
  localparam int unsigned LIMIT = 20;
  grm_packet open_pkt, short_pkt, rival_pkt, long_pkt;
  grm_packet whole[$];
  grm_port_ctl sink_ctl, rival_ctl;
  int cuts, eeps, spills;
  longint rival_base;
  string what;

  what = "sink_owed_second_next";
  sink_ctl = port_ctl(OWED_SINK);
  rival_ctl = port_ctl(OWED_RIVAL);
  owed_setup(LIMIT);
  tmo_clog(OWED_RIVAL, 2);
  cuts = model_cut_count();
  eeps = tmo_eeps[OWED_SINK][OWED_VC];
  spills = model_spill_count(OWED_SINK, OWED_VC);

  // open packet of <2,1>, stalled after two words out
  rival_base = rival_ctl.words_on_vc[OWED_VC];
  open_pkt = new_packet(OWED_RIVAL, 60);
  send(OWED_RIVAL, OWED_VC, open_pkt);
  tmo_wait_sent(OWED_RIVAL);
  for (int c = 0; c < 2000 && rival_ctl.words_on_vc[OWED_VC] - rival_base < 2; c++)
    @(posedge clk);
  repeat (40) @(posedge clk);

  // short packet, and the rival once its first word is out
  owed_arm();
  @(negedge clk);
  short_pkt = new_packet(OWED_SINK, 9);
  send(OWED_SINK, OWED_VC, short_pkt);
  owed_wait_out(OWED_SINK, 1, 200);
  rival_pkt = new_packet(OWED_SINK, 20);
  send(OWED_RIVAL, OWED_VC, rival_pkt);

  // expiry, then the long packet and the credits
  owed_wait_close(LIMIT);
  if (!owed_check_stage(what, short_pkt, rival_pkt.words.size(), LIMIT, 1'b1)) return;
  if (rival_ctl.words_on_vc[OWED_VC] - rival_base != 2)
    sb.error($sformatf("%s: open packet of <%0d,%0d> not held at two words at the close", what,
                       OWED_RIVAL, OWED_VC));
  long_pkt = new_packet(OWED_SINK, 300);
  send(OWED_SINK, OWED_VC, long_pkt);
  while (longint'(tb_cycle) < owed_close_by(LIMIT) + OWED_RETURN) @(negedge clk);
  sink_ctl.depth[OWED_VC] = 32;
  sink_ctl.drain_pct = 100;
  repeat (200) @(posedge clk);
  rival_ctl.drain_pct = 100;
  expect_quiet(what);
  owed_armed = 1'b0;

  whole.push_back(rival_pkt);
  whole.push_back(long_pkt);
  owed_check_end(what, short_pkt, whole, cuts, eeps, spills);
  begin
    grm_packet rival_got, long_got;
    rival_got = find_received(sink_ctl, rival_pkt, 1'b1);
    long_got = find_received(sink_ctl, long_pkt, 1'b1);
    if (rival_got != null && long_got != null) begin
      if (rival_got.last_cycle >= long_got.first_cycle &&
          long_got.last_cycle >= rival_got.first_cycle)
        sb.error($sformatf("%s: 20-byte and 300-byte packets overlap on <%0d,%0d>", what,
                           OWED_SINK, OWED_VC));
      $display("OWED %s: %s packet first on <%0d,%0d>", what,
               rival_got.first_cycle < long_got.first_cycle ? "20-byte" : "300-byte", OWED_SINK,
               OWED_VC);
    end
  end
  fault_counters(what);
endtask

// ============================================================================
// sink_owed_second_current
// ============================================================================
// <2,1> has no open packet, and its 20-byte packet to port 1 comes in 2 to 7
// cycles after the short packet, so it is the current owner of <1,1> from the
// short tail's release. Port 1 gets its credits back 8 cycles after the close
// has come, before the owner's own timer, started again by the close, can
// expire. One phase per offset, each from idle.
task automatic owed_current_phase(input int offset);
  localparam int unsigned LIMIT = 40;
  grm_packet short_pkt, rival_pkt;
  grm_packet whole[$];
  grm_port_ctl sink_ctl;
  int cuts, eeps, spills;
  longint start;
  string what;

  what = $sformatf("sink_owed_second_current, rival %0d cycles behind", offset);
  sink_ctl = port_ctl(OWED_SINK);
  owed_setup(LIMIT);
  cuts = model_cut_count();
  eeps = tmo_eeps[OWED_SINK][OWED_VC];
  spills = model_spill_count(OWED_SINK, OWED_VC);

  owed_arm();
  @(negedge clk);
  start = longint'(tb_cycle) + 1;
  short_pkt = new_packet(OWED_SINK, 9);
  rival_pkt = new_packet(OWED_SINK, 20);
  send(OWED_SINK, OWED_VC, short_pkt);
  pipe_edge_send_at(OWED_RIVAL, OWED_VC, rival_pkt, start + offset);

  owed_wait_close(LIMIT);
  if (!owed_check_stage(what, short_pkt, rival_pkt.words.size(), LIMIT, 1'b0)) return;
  if (owed_rx_at[OWED_RIVAL][0] - owed_rx_at[OWED_SINK][0] != offset)
    sb.error($sformatf("%s: rival head in %0d cycles after the short head", what,
                       owed_rx_at[OWED_RIVAL][0] - owed_rx_at[OWED_SINK][0]));
  while (longint'(tb_cycle) < owed_close_by(LIMIT) + OWED_RETURN) @(negedge clk);
  sink_ctl.depth[OWED_VC] = 32;
  sink_ctl.drain_pct = 100;
  expect_quiet(what);
  owed_armed = 1'b0;

  whole.push_back(rival_pkt);
  owed_check_end(what, short_pkt, whole, cuts, eeps, spills);
  codec_restart(OWED_SINK, 32);
  repeat (100) @(posedge clk);
endtask

task automatic test_sink_owed_second_current();
  for (int offset = 2; offset <= 7; offset++) owed_current_phase(offset);
  fault_counters("sink_owed_second_current");
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_owed_test(input string name, output bit handled);
  handled = 1'b1;
  case (name)
    "sink_owed_second_next":    test_sink_owed_second_next();
    "sink_owed_second_current": test_sink_owed_second_current();
    default:                    handled = 1'b0;
  endcase
endtask
