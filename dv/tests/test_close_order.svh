// ============================================================================
// test_close_order.svh : random sweep of close and abort orderings
// ============================================================================

// Included in grm_tb_top.

localparam int          ORDER_PHASES    = 36;
localparam int          ORDER_LA_FIRST  = 176;
localparam int          ORDER_LA_SECOND = 177;
localparam int          ORDER_LA_BOTH   = 178;
localparam int unsigned ORDER_DRAIN     = 60000;
localparam int unsigned ORDER_WAIT      = 20000;
localparam int unsigned ORDER_SILENCE   = 400;

localparam int unsigned ORDER_LONG_LIMITS[3] = '{8, 16, 40};

// ============================================================================
// Phase settings
// ============================================================================
// One phase at a time. The stream and the rival send on the same VC, so
// they meet on the output VCs of both sinks.
int          order_source = 1;
int          order_rival;
int          order_sink       [2];
int          order_vc;
int unsigned order_source_limit;
int unsigned order_rival_limit;
int unsigned order_sink_limit [2];
bit          order_deleted    [2];
int          order_both_del;
int unsigned order_depth      [2];
int unsigned order_withhold   [2];
int unsigned order_drain      [2];
int unsigned order_windows    [2];
bit          order_pace;
grm_packet   order_stream     [$];
int          order_stream_cut [$];
int          order_stream_gap [$];
grm_packet   order_rivals     [$];
int          order_rival_cut  [$];
int          order_rival_gap  [$];
int unsigned order_rival_delay;
int          order_fault;
int          order_fault_port;
int          order_fault_tail;
int unsigned order_fault_delay;
int unsigned order_fault_hold;

// Slack of the spill and routing-error counters, for packets whose branch a
// fault made optional and that never arrived. The model forgets them at the
// end of their phase, so that a later EEP alone cannot be given to one.
int          order_spill_slack [NUM_PORTS][NUM_VCS];
int          order_route_slack [NUM_PORTS];

string order_deletes[4] = '{"neither port", "the first", "the second", "both ports"};

localparam int ORDER_FAULT_NONE    = 0;
localparam int ORDER_FAULT_LINK    = 1;
localparam int ORDER_FAULT_DISABLE = 2;

// ============================================================================
// Tail monitor
// ============================================================================
// End words of the stream's input VC on the receive pins
bit order_armed = 1'b0;
int order_tails;

always @(posedge clk)
  if (order_armed && rx_valid[order_source] === 1'b1 && link_up[order_source] === 1'b1 &&
      port_ready[order_source] === 1'b1 && int'(rx_vc[order_source]) == order_vc &&
      rx_flag[order_source] != '0)
    order_tails++;

// Last cycle a word left the switch on any port
longint order_last_sent = 0;

always @(posedge clk)
  if (tx_valid != '0) order_last_sent = longint'(tb_cycle);

// ============================================================================
// Draws
// ============================================================================
// A limit of one is drawn most often, because a close then lands within a
// cycle of the grant that starts its run
function automatic int unsigned order_limit();
  int pick;
  pick = $urandom_range(99);
  if (pick < 30) return 1;
  if (pick < 70) return 2 + $urandom_range(2);
  return ORDER_LONG_LIMITS[$urandom_range(2)];
endfunction

// A deleted tail past byte 0 takes two output words, and its second word
// is owed when the first takes the last credit
function automatic int order_size(input bit owed);
  int words;
  if (owed) return 8 * (1 + $urandom_range(1)) + 1 + $urandom_range(6);
  words = 1 + $urandom_range(3);
  return words == 1 ? 4 + $urandom_range(3) : 8 * (words - 1) + $urandom_range(7);
endfunction

function automatic int order_address();
  int pick;
  pick = $urandom_range(99);
  if (pick < 35) return ORDER_LA_FIRST;
  if (pick < 60) return ORDER_LA_SECOND;
  return ORDER_LA_BOTH;
endfunction

// Packets of one source, some stopping after their first words for a gap
// drawn around the source limit
task automatic order_draw_packets(input int count, input int unsigned limit,
                                  output grm_packet packets[$], output int cuts[$],
                                  output int gaps[$]);
  packets.delete();
  cuts.delete();
  gaps.delete();
  repeat (count) begin
    grm_packet pkt;
    int words;
    pkt = new_packet(order_address(), order_size($urandom_range(1) != 0));
    words = pkt.words.size();
    packets.push_back(pkt);
    if (words > 1 && $urandom_range(99) < 45) begin
      cuts.push_back($urandom_range(1) != 0 ? 1 : 1 + $urandom_range(words - 2));
      gaps.push_back($urandom_range(2 * limit + 6));
    end else begin
      cuts.push_back(0);
      gaps.push_back(0);
    end
  end
endtask

function automatic string order_name(input int address);
  if (address == ORDER_LA_FIRST) return "first";
  if (address == ORDER_LA_SECOND) return "second";
  return "both";
endfunction

// Strings chosen apart, because a conditional operator pads the shorter
// literal to the width of the longer
function automatic string order_text(input bit choice, input string chosen, input string other);
  return choice ? chosen : other;
endfunction

function automatic string order_list(input grm_packet packets[$], input int cuts[$],
                                     input int gaps[$]);
  string text;
  text = "";
  foreach (packets[i]) begin
    text = {text, $sformatf("%s%0d bytes to %s", order_text(i == 0, "", ", "),
                            packets[i].bytes.size(), order_name(packets[i].bytes[0]))};
    if (cuts[i] != 0)
      text = {text, $sformatf(" stopping %0d cycles after word %0d", gaps[i], cuts[i])};
  end
  return text;
endfunction

// ============================================================================
// Stimulus
// ============================================================================
// Whole packets are queued at once, so they leave the codec back to back
task automatic order_send(input int port, input grm_packet packets[$], input int cuts[$],
                          input int gaps[$]);
  foreach (packets[i]) begin
    if (cuts[i] == 0) begin
      send(port, order_vc, packets[i]);
    end else begin
      send(port, order_vc, tmo_piece(packets[i], 0, cuts[i]));
      tmo_wait_sent(port, ORDER_WAIT);
      repeat (gaps[i]) @(posedge clk);
      send(port, order_vc, tmo_piece(packets[i], cuts[i], packets[i].words.size() - cuts[i]));
    end
  end
  tmo_wait_sent(port, ORDER_WAIT);
endtask

// Credit on the output VC held back for windows around the sink limit
task automatic order_hold_credit(input int side);
  grm_port_ctl ctl;
  int out_vc;
  ctl = port_ctl(order_sink[side]);
  out_vc = model_out_vc(order_source, order_vc, order_sink[side]);
  repeat (order_windows[side]) begin
    repeat ($urandom_range(60)) @(posedge clk);
    @(negedge clk);
    ctl.starve[out_vc] = 1'b1;
    repeat (1 + $urandom_range(2 * order_sink_limit[side] + 12)) @(posedge clk);
    @(negedge clk);
    ctl.starve[out_vc] = 1'b0;
  end
endtask

// The sink goes down a few cycles after a tail of the stream comes in, by
// its link or by a committed disable, and comes back
task automatic order_fall(input string what);
  int port;
  port = order_fault_port;
  for (int c = 0; c < ORDER_WAIT && order_tails < order_fault_tail; c++) @(posedge clk);
  if (order_tails < order_fault_tail) begin
    sb.error($sformatf("%s: tail %0d of the stream never came in", what, order_fault_tail));
    return;
  end
  repeat (order_fault_delay) @(posedge clk);
  @(negedge clk);
  model_set_uncertain(port, 1);
  if (order_fault == ORDER_FAULT_DISABLE) begin
    tmo_port_enable(port, 1'b0);
    cfg_commit();
  end else begin
    port_ctl(port).link_req = 1'b0;
  end
  repeat (order_fault_hold) @(posedge clk);
  if (order_fault == ORDER_FAULT_DISABLE) begin
    tmo_port_enable(port, 1'b1);
    cfg_commit();
  end else begin
    port_ctl(port).link_req = 1'b1;
  end
  wait_port_up(port, 5000);
  model_set_uncertain(port, 0);
endtask

// The drain ends once the model owes nothing, or once the codecs are idle
// and no word has left the switch for a while. The second case leaves an
// EEP alone whose candidates a fall made optional to the end-of-phase
// matching, because the model counts a packet that must arrive among them
// as owed until then.
task automatic order_wait_drain();
  for (int unsigned c = 0; c < ORDER_DRAIN; c++) begin
    @(posedge clk);
    if (codecs_idle() && (model_expect_count() == 0 ||
                          longint'(tb_cycle) - order_last_sent > longint'(ORDER_SILENCE)))
      break;
  end
  repeat (100) @(posedge clk);
endtask

// ============================================================================
// Checks
// ============================================================================
// An idle input VC holds at least its quota of receive credits
task automatic order_check_credits(input string what);
  int port, vc;
  for (int c = 0; c < 1000; c++) begin
    port = -1;
    for (int p = 1; p < NUM_PORTS && port < 0; p++)
      for (int v = 0; v < NUM_VCS && port < 0; v++)
        if (tmo_credits[p][v] < int'(TMO_QUOTA)) begin
          port = p;
          vc = v;
        end
    if (port < 0) return;
    @(posedge clk);
  end
  sb.error($sformatf("%s: <%0d,%0d> holds %0d receive credits after the drain, expected %0d or more",
                     what, port, vc, tmo_credits[port][vc], TMO_QUOTA));
endtask

// One counter against the model's range
task automatic order_counter(input string what, input int index, input int low, input int high,
                             inout int wrong);
  logic [31:0] data;
  apb_read(WIN_COUNTERS + 16'(4 * index), data);
  if ($isunknown(data) || data < 32'(low) || data > 32'(high)) begin
    wrong++;
    if (wrong <= 8)
      sb.error($sformatf("%s: counter %0d %s reads %0d, model %0d%s", what, index,
                         stat_name(index), data, low,
                         order_text(high == low, "", $sformatf(" to %0d", high))));
  end
endtask

// Counters of the ports in the set against the model, of the kinds in the
// mask (received, received with EEP, sent, sent with EEP, spilled, then the
// port counters) on every VC. The spill and routing-error counters take the
// slack of forgotten packets.
localparam int ORDER_SOURCE_COUNTS = 6'b110011;
localparam int ORDER_SINK_COUNTS   = 6'b001100;
localparam int ORDER_ALL_COUNTS    = 6'b111111;

task automatic order_counters(input string what, input int ports, input int kinds);
  int wrong;
  wrong = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    int loose_port;
    if (!ports[p]) continue;
    loose_port = order_route_slack[p];
    for (int v = 0; v < NUM_VCS; v++) begin
      int spills, loose;
      for (int k = 0; k < 4; k++)
        if (kinds[k])
          order_counter(what, 80 * k + 8 * p + v, model_packet_count(k, p, v),
                        model_packet_count(k, p, v), wrong);
      loose = model_packet_count(PACKETS_LOOSE, p, v);
      loose_port += loose;
      spills = model_spill_count(p, v);
      if (kinds[4])
        order_counter(what, STAT_SPILL + 8 * p + v, spills,
                      spills + loose + order_spill_slack[p][v], wrong);
    end
    if (kinds[5])
      for (int k = 0; k < 6; k++) begin
        int low;
        low = k == STAT_ROUTING ? model_route_error_count(p) : 0;
        order_counter(what, STAT_PORT + 6 * p + k, low,
                      k == STAT_ROUTING ? low + loose_port : low, wrong);
      end
  end
endtask

// ============================================================================
// One phase
// ============================================================================
task automatic order_phase(input int index, inout int cut_total, inout int whole_total);
  int ports[NUM_PORTS - 1];
  int sources[2];
  int out_vc[2], eeps[2];
  int cuts, matched, unmatched;
  longint first_cycle;
  string what, fault_text;

  what = $sformatf("close_order_sweep, phase %0d", index);
  first_cycle = longint'(tb_cycle);

  // ports and VC
  foreach (ports[i]) ports[i] = i + 1;
  for (int i = NUM_PORTS - 2; i > 0; i--) begin
    int j, swap;
    j = $urandom_range(i);
    swap = ports[i];
    ports[i] = ports[j];
    ports[j] = swap;
  end
  order_source  = ports[0];
  order_rival   = ports[1];
  order_sink[0] = ports[2];
  order_sink[1] = ports[3];
  order_vc      = $urandom_range(NUM_VCS - 1);
  sources       = '{order_source, order_rival};

  // limits and routes
  order_source_limit = order_limit();
  order_rival_limit  = order_limit();
  foreach (order_sink[s]) begin
    order_sink_limit[s] = order_limit();
    order_deleted[s]    = $urandom_range(99) < 60;
  end
  order_both_del = $urandom_range(3);
  for (int p = 1; p < NUM_PORTS; p++) tmo_set(p, 0, 0);
  tmo_set(order_source, order_source_limit, 0);
  tmo_set(order_rival, order_rival_limit, 0);
  foreach (order_sink[s]) tmo_set(order_sink[s], 0, order_sink_limit[s]);
  cfg_route(ORDER_LA_FIRST, 1 << order_sink[0], MODE_SINGLE,
            order_deleted[0] ? 1 << order_sink[0] : 0);
  cfg_route(ORDER_LA_SECOND, 1 << order_sink[1], MODE_SINGLE,
            order_deleted[1] ? 1 << order_sink[1] : 0);
  cfg_route(ORDER_LA_BOTH, (1 << order_sink[0]) | (1 << order_sink[1]), MODE_MCAST,
            (order_both_del[0] ? 1 << order_sink[0] : 0) |
            (order_both_del[1] ? 1 << order_sink[1] : 0));
  cfg_commit();

  // codecs
  order_pace = $urandom_range(1) != 0;
  for (int p = 1; p < NUM_PORTS; p++) port_ctl(p).pace = order_pace;
  foreach (order_sink[s]) begin
    grm_port_ctl ctl;
    ctl = port_ctl(order_sink[s]);
    order_depth[s]    = $urandom_range(1) != 0 ? 1 : 2 + $urandom_range(2);
    order_withhold[s] = $urandom_range(40);
    order_drain[s]    = 50 + $urandom_range(50);
    order_windows[s]  = 1 + $urandom_range(3);
    ctl.withhold_pct = order_withhold[s];
    ctl.drain_pct    = order_drain[s];
    out_vc[s] = model_out_vc(order_source, order_vc, order_sink[s]);
  end
  fork
    codec_restart(order_sink[0], order_depth[0]);
    codec_restart(order_sink[1], order_depth[1]);
  join
  foreach (order_sink[s]) eeps[s] = tmo_eeps[order_sink[s]][out_vc[s]];

  // packets
  order_draw_packets(2 + $urandom_range(4), order_source_limit, order_stream, order_stream_cut,
                     order_stream_gap);
  order_draw_packets(1 + $urandom_range(3), order_rival_limit, order_rivals, order_rival_cut,
                     order_rival_gap);
  order_rival_delay = $urandom_range(60);

  // a fall of a sink in every third phase, by link and disable in turn
  order_fault = ORDER_FAULT_NONE;
  fault_text = "no fall";
  if (index % 3 == 2) begin
    order_fault       = (index / 3) % 2 == 0 ? ORDER_FAULT_LINK : ORDER_FAULT_DISABLE;
    order_fault_port  = order_sink[$urandom_range(1)];
    order_fault_tail  = 1 + $urandom_range(order_stream.size() - 1);
    order_fault_delay = $urandom_range(16);
    order_fault_hold  = 20 + $urandom_range(40);
    fault_text = $sformatf("%s of port %0d %0d cycles after tail %0d comes in, for %0d cycles",
                           order_text(order_fault == ORDER_FAULT_LINK, "link drop", "disable"),
                           order_fault_port, order_fault_delay, order_fault_tail,
                           order_fault_hold);
  end

  $display("CLOSE ORDER phase %0d: VC %0d, %s sources, source limits %0d on port %0d and %0d on port %0d",
           index, order_vc, order_text(order_pace, "paced", "unpaced"), order_source_limit,
           order_source, order_rival_limit, order_rival);
  foreach (order_sink[s])
    $display("CLOSE ORDER phase %0d: %s sink port %0d, limit %0d, %s, depth %0d, withhold %0d %%, drain %0d %%, %0d credit holds",
             index, order_text(s == 0, "first", "second"), order_sink[s], order_sink_limit[s],
             order_text(order_deleted[s], "deleting", "whole"), order_depth[s], order_withhold[s],
             order_drain[s], order_windows[s]);
  $display("CLOSE ORDER phase %0d: multicast deletes on %s", index, order_deletes[order_both_del]);
  $display("CLOSE ORDER phase %0d: stream %s", index,
           order_list(order_stream, order_stream_cut, order_stream_gap));
  $display("CLOSE ORDER phase %0d: rival %0d cycles later, %s", index, order_rival_delay,
           order_list(order_rivals, order_rival_cut, order_rival_gap));
  $display("CLOSE ORDER phase %0d: %s", index, fault_text);

  // stimulus
  cuts = model_cut_count();
  matched = model_count(COUNT_MATCHED);
  order_tails = 0;
  order_armed = 1'b1;
  fork
    order_send(order_source, order_stream, order_stream_cut, order_stream_gap);
    begin
      repeat (order_rival_delay) @(posedge clk);
      order_send(order_rival, order_rivals, order_rival_cut, order_rival_gap);
    end
    order_hold_credit(0);
    order_hold_credit(1);
    if (order_fault != ORDER_FAULT_NONE) order_fall(what);
  join
  order_armed = 1'b0;

  // drain
  foreach (order_sink[s]) begin
    grm_port_ctl ctl;
    ctl = port_ctl(order_sink[s]);
    ctl.starve = '{default: 1'b0};
    ctl.withhold_pct = 0;
    ctl.drain_pct = 100;
  end
  order_wait_drain();
  pipe_check_ends(what);
  unmatched = model_unmatched_report(10);
  if (unmatched != 0)
    sb.error($sformatf("%s: %0d packet(s) or EEP(s) owed or unmatched after the drain", what,
                       unmatched));
  order_check_credits(what);

  // forget the packets a fall made optional
  foreach (sources[i]) begin
    for (int v = 0; v < NUM_VCS; v++) begin
      int loose;
      loose = model_packet_count(PACKETS_LOOSE, sources[i], v);
      order_spill_slack[sources[i]][v] += loose;
      order_route_slack[sources[i]] += loose;
    end
    model_drop_input(sources[i]);
  end
  order_counters(what, (1 << order_source) | (1 << order_rival), ORDER_SOURCE_COUNTS);
  order_counters(what, (1 << order_sink[0]) | (1 << order_sink[1]), ORDER_SINK_COUNTS);

  cuts = model_cut_count() - cuts;
  matched = model_count(COUNT_MATCHED) - matched;
  cut_total += cuts;
  whole_total += matched - cuts;
  $display("CLOSE ORDER phase %0d: %0d deliveries, %0d cut, %0d EEP words on <%0d,%0d> and %0d on <%0d,%0d>, cycles %0d to %0d",
           index, matched, cuts, tmo_eeps[order_sink[0]][out_vc[0]] - eeps[0], order_sink[0],
           out_vc[0], tmo_eeps[order_sink[1]][out_vc[1]] - eeps[1], order_sink[1], out_vc[1], first_cycle,
           tb_cycle);
endtask

// ============================================================================
// close_order_sweep
// ============================================================================
task automatic test_close_order_sweep();
  int cut_total, whole_total;

  for (int p = 1; p < NUM_PORTS; p++) port_ctl(p).loosen_on_down = 1'b1;
  cut_total = 0;
  whole_total = 0;
  for (int index = 0; index < ORDER_PHASES; index++) order_phase(index, cut_total, whole_total);

  order_counters("close_order_sweep", 10'h3FF, ORDER_ALL_COUNTS);
  $display("CLOSE ORDER %0d phases, %0d deliveries whole, %0d cut", ORDER_PHASES, whole_total,
           cut_total);
  if (cut_total == 0 || whole_total == 0)
    sb.error($sformatf("close_order_sweep: %0d deliveries whole and %0d cut, expected both",
                       whole_total, cut_total));

  for (int p = 1; p < NUM_PORTS; p++) begin
    tmo_set(p, 0, 0);
    port_ctl(p).loosen_on_down = 1'b0;
    port_ctl(p).withhold_pct = 0;
    port_ctl(p).drain_pct = 100;
  end
  cfg_commit();
  set_pacing(1'b1);
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_close_order_test(input string name, output bit handled);
  handled = 1'b1;
  case (name)
    "close_order_sweep": test_close_order_sweep();
    default:             handled = 1'b0;
  endcase
endtask
