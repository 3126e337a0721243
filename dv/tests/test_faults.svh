// ============================================================================
// test_faults.svh : random traffic under timeouts and port faults
// ============================================================================

// Included in grm_tb_top.

import "DPI-C" function int model_packet_count(int which, int port, int vc);

localparam int PACKETS_RX       = 0;
localparam int PACKETS_RX_EEP   = 1;
localparam int PACKETS_TX       = 2;
localparam int PACKETS_TX_EEP   = 3;
localparam int PACKETS_LOOSE    = 4;
localparam int PACKETS_VOID     = 5;
localparam int PACKETS_VOID_EEP = 6;

localparam int unsigned FAULT_ROUNDS  = 4;
localparam int unsigned FAULT_PACKETS = 250;
localparam int unsigned FAULT_MARGIN  = 800;
localparam int unsigned FAULT_LIMIT   = 300;

// Logical addresses kept out of the random draw for the staged stalls
localparam int FAULT_LA_FIRST_STAGED = 250;
localparam int FAULT_LA_SINK         = 252;
localparam int FAULT_LA_SOURCE       = 253;

localparam int FAULT_STALL_VC = 7;

int fault_route_ports[NUM_LOG_ADDRS];

// ============================================================================
// Helpers
// ============================================================================
// Random single, multicast and group-adaptive routes over the link ports
task automatic fault_routes();
  for (int la = FIRST_LOG_ADDR; la < FAULT_LA_FIRST_STAGED; la++) begin
    int kind, ports;
    kind = $urandom_range(2);
    if (kind == 0) begin
      ports = 1 << (1 + $urandom_range(NUM_PORTS - 2));
      cfg_route(la, ports, MODE_SINGLE, $urandom_range(1) != 0 ? ports : 0);
    end else begin
      ports = 0;
      while ($countones(ports) < 2) ports = $urandom_range(10'h3FE) & 10'h3FE;
      cfg_route(la, ports, kind == 1 ? MODE_MCAST : MODE_GAR, $urandom_range(10'h3FF) & ports);
    end
    fault_route_ports[la] = ports;
  end
endtask

// An address whose ports all lie in allowed, now and then an invalid one
function automatic int fault_address(input int allowed);
  int pick;
  pick = $urandom_range(99);
  if (pick < 3) return 10 + $urandom_range(21);
  if (pick < 70)
    for (int tries = 0; tries < 40; tries++) begin
      int la;
      la = FIRST_LOG_ADDR + $urandom_range(FAULT_LA_FIRST_STAGED - FIRST_LOG_ADDR - 1);
      if ((fault_route_ports[la] & ~allowed) == 0) return la;
    end
  for (int tries = 0; tries < 100; tries++) begin
    int q;
    q = 1 + $urandom_range(NUM_PORTS - 2);
    if (allowed[q]) return q;
  end
  return 10;
endfunction

function automatic int fault_length();
  int pick;
  pick = $urandom_range(99);
  if (pick < 10) return 1 + $urandom_range(2);
  if (pick < 80) return 1 + $urandom_range(40);
  return 41 + $urandom_range(300);
endfunction

// One random link port of the set
function automatic int fault_pick(input int set);
  int q;
  do q = 1 + $urandom_range(NUM_PORTS - 2); while (!set[q]);
  return q;
endfunction

// An in-band command packet from a link port to port 0, and its reply from
// port 0 to another link port
task automatic fault_inband(input int sources, input int sinks);
  byte unsigned cmds[$];
  byte unsigned path[$];
  int src, vc, reply_len;

  src = fault_pick(sources);
  vc  = $urandom_range(NUM_VCS - 1);
  ib_add(cmds, IB_READ, REG_ID);
  ib_add(cmds, IB_WRITE, REG_MCAST_WAIT, 16 + $urandom_range(200));
  ib_add(cmds, IB_READ, ib_vn_map(src, vc));
  path.push_back(8'(fault_pick(sinks)));
  ib_send(src, vc, path, cmds, reply_len);
  if (reply_len <= 0)
    sb.error($sformatf("faults: in-band packet from <%0d,%0d> gets no reply (%0d)", src, vc,
                       reply_len));
endtask

// A link port goes down and comes back while its packets are under way
task automatic fault_link(input int port);
  model_set_uncertain(port, 1);
  port_ctl(port).link_req = 1'b0;
  repeat (20 + $urandom_range(200)) @(posedge clk);
  port_ctl(port).link_req = 1'b1;
  wait_port_up(port, 5000);
  model_set_uncertain(port, 0);
endtask

task automatic fault_disable(input int port);
  model_set_uncertain(port, 1);
  tmo_port_enable(port, 1'b0);
  cfg_commit();
  repeat (20 + $urandom_range(200)) @(posedge clk);
  tmo_port_enable(port, 1'b1);
  cfg_commit();
  wait_port_up(port, 5000);
  model_set_uncertain(port, 0);
endtask

// Long packets into and out of the port, then the fault once both are open
task automatic fault_event(input int port, input int other, input bit by_disable);
  longint sent, received;
  sent = port_ctl(port).words_sent;
  received = port_ctl(port).words_received;
  send(port, $urandom_range(NUM_VCS - 1), new_packet(other, 600));
  send(other, $urandom_range(NUM_VCS - 1), new_packet(port, 600));
  for (int c = 0; c < 4000; c++) begin
    @(posedge clk);
    if (port_ctl(port).words_sent - sent >= 20 && port_ctl(port).words_received - received >= 20)
      break;
  end
  if (by_disable) fault_disable(port);
  else fault_link(port);
endtask

task automatic fault_traffic(input int sources, input int sinks, input int unsigned count);
  for (int unsigned i = 0; i < count; i++) begin
    send(fault_pick(sources), $urandom_range(NUM_VCS - 1),
         new_packet(fault_address(sinks), fault_length()));
    if (i % 50 == 49) repeat ($urandom_range(150)) @(posedge clk);
  end
endtask

task automatic fault_codecs();
  for (int p = 1; p < NUM_PORTS; p++) begin
    port_ctl(p).loosen_on_down = 1'b1;
    port_ctl(p).withhold_pct = $urandom_range(40);
    port_ctl(p).drain_pct = 40 + $urandom_range(60);
    port_ctl(p).pace = 1'($urandom_range(1));
    codec_restart(p, 4 + $urandom_range(28));
  end
endtask

// Every counter of every port against the model. A packet with a branch made
// optional by a fault may or may not have been spilled and counted as a
// routing error, so those two are checked against a range. An end word on the
// pins in the cycle its link fell is void at the codec and is not counted as
// sent.
task automatic fault_counters(input string what);
  logic [31:0] data;
  int unsigned wrong;
  wrong = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    int loose_port;
    loose_port = 0;
    for (int v = 0; v < NUM_VCS; v++) begin
      int want[4];
      int loose, spills;
      for (int k = 0; k < 4; k++) begin
        want[k] = model_packet_count(k, p, v);
        apb_read(WIN_COUNTERS + 16'(4 * (80 * k + 8 * p + v)), data);
        if ($isunknown(data) || data != 32'(want[k])) begin
          wrong++;
          if (wrong <= 8)
            sb.error($sformatf("%s: counter %0d %s reads %0d, model %0d", what,
                               80 * k + 8 * p + v, stat_name(80 * k + 8 * p + v), data, want[k]));
        end
      end
      loose = model_packet_count(PACKETS_LOOSE, p, v);
      loose_port += loose;
      spills = model_spill_count(p, v);
      apb_read(WIN_COUNTERS + 16'(4 * (STAT_SPILL + 8 * p + v)), data);
      if ($isunknown(data) || data < 32'(spills) || data > 32'(spills + loose)) begin
        wrong++;
        if (wrong <= 8)
          sb.error($sformatf("%s: spill counter of <%0d,%0d> reads %0d, model %0d to %0d", what, p,
                             v, data, spills, spills + loose));
      end
    end
    for (int k = 0; k < 6; k++) begin
      int low, high;
      low = 0;
      high = 0;
      if (k == STAT_ROUTING) begin
        low = model_route_error_count(p);
        high = low + loose_port;
      end
      apb_read(WIN_COUNTERS + 16'(4 * (STAT_PORT + 6 * p + k)), data);
      if ($isunknown(data) || data < 32'(low) || data > 32'(high)) begin
        wrong++;
        if (wrong <= 8)
          sb.error($sformatf("%s: counter %0d %s reads %0d, model %0d to %0d", what,
                             STAT_PORT + 6 * p + k, stat_name(STAT_PORT + 6 * p + k), data, low,
                             high));
      end
    end
  end
  $display("%s: counters of %0d ports read, %0d differ", what, NUM_PORTS, wrong);
endtask

// ============================================================================
// Staged stalls with background traffic
// ============================================================================
// The sink port's codec keeps two words per VC, so a unicast and one branch of
// a multicast stall there and are cut by its sink timer. The source port stops
// a multicast after six words and is cut by its source timer on both
// branches. Only these four branches may be cut, because no other port has a
// timer and no background packet goes to the sink port.
task automatic fault_stalls(input int source, input int feeder, input int sink, input int partner,
                            input int third, input int fault, input int round);
  grm_packet stalled;
  int background, cuts;
  int all_ports;

  all_ports = 10'h3FE;
  background = all_ports & ~(1 << source) & ~(1 << sink);
  cuts = model_cut_count();

  cfg_route(FAULT_LA_SINK, (1 << sink) | (1 << partner), MODE_MCAST, 1 << partner);
  cfg_route(FAULT_LA_SOURCE, (1 << partner) | (1 << third), MODE_MCAST, 1 << third);
  cfg_commit();

  port_ctl(sink).withhold_pct = 0;
  tmo_clog(sink, 2);
  send(feeder, 1, new_packet(sink, 200));
  send(feeder, 2, new_packet(FAULT_LA_SINK, 200));
  stalled = new_packet(FAULT_LA_SOURCE, 300);
  send(source, FAULT_STALL_VC, tmo_piece(stalled, 0, 6));

  fork
    fault_traffic(background & ~(1 << fault), background & ~(1 << sink), 120);
    fault_inband(background & ~(1 << fault), background & ~(1 << fault));
    begin
      repeat (200 + $urandom_range(400)) @(posedge clk);
      fault_event(fault, fault_pick(background & ~(1 << fault)), round % 2 == 0);
    end
  join

  tmo_wait_sent(source, 20000);
  repeat (2 * FAULT_LIMIT + FAULT_MARGIN) @(posedge clk);
  send(source, FAULT_STALL_VC, tmo_piece(stalled, 6, stalled.words.size() - 6));
  send(source, FAULT_STALL_VC, new_packet(partner, 40));
  tmo_unclog(sink);
  expect_quiet($sformatf("faults, round %0d, staged stalls", round), 300000);
  tmo_check_cuts($sformatf("faults, round %0d, staged stalls", round), cuts, 4);
  codec_restart(sink, 4 + $urandom_range(28));
  port_ctl(sink).drain_pct = 40 + $urandom_range(60);
  port_ctl(sink).withhold_pct = $urandom_range(40);
endtask

// ============================================================================
// fault_mix
// ============================================================================
// Random unicast, multicast, group-adaptive and in-band traffic between all
// ten ports. In every round a source and a sink timer fire on staged stalls
// while other traffic runs, a port loses its link or is disabled in
// mid-packet, and every counter is read and compared with the model.
task automatic test_fault_mix();
  int all_ports;
  int previous_source, previous_sink;
  int void_tails;

  ib_model_reset();
  all_ports = 10'h3FE;
  fault_routes();
  cfg_commit();
  fault_codecs();
  previous_source = 0;
  previous_sink = 0;

  for (int round = 0; round < FAULT_ROUNDS; round++) begin
    int order[NUM_PORTS - 1];
    int source, feeder, sink, partner, third, fault;
    int src_limit, sink_limit;
    string how;

    foreach (order[i]) order[i] = i + 1;
    for (int i = NUM_PORTS - 2; i > 0; i--) begin
      int j, t;
      j = $urandom_range(i);
      t = order[i];
      order[i] = order[j];
      order[j] = t;
    end
    source  = order[0];
    feeder  = order[1];
    sink    = order[2];
    partner = order[3];
    third   = order[4];
    fault   = order[5];

    // timers of this round only
    tmo_set(previous_source, 0, 0);
    tmo_set(previous_sink, 0, 0);
    src_limit = FAULT_LIMIT + $urandom_range(FAULT_LIMIT);
    sink_limit = FAULT_LIMIT + $urandom_range(FAULT_LIMIT);
    tmo_set(source, src_limit, 0);
    tmo_set(sink, 0, sink_limit);
    cfg_commit();
    previous_source = source;
    previous_sink = sink;
    how = round % 2 == 0 ? "link" : "disable";
    $display("FAULTS round %0d: source stall at %0d (%0d), sink stall at %0d (%0d), fault at %0d by %s and then the other way",
             round, source, src_limit, sink, sink_limit, fault, how);

    // every port to every port, with the fault in mid-traffic
    fork
      fault_traffic(all_ports, all_ports, FAULT_PACKETS);
      repeat (2) fault_inband(all_ports & ~(1 << fault), all_ports & ~(1 << fault));
      begin
        repeat (300 + $urandom_range(600)) @(posedge clk);
        fault_event(fault, fault_pick(all_ports & ~(1 << fault)), round % 2 != 0);
      end
    join
    expect_quiet($sformatf("faults, round %0d, random traffic", round), 400000);
    fault_counters($sformatf("faults, round %0d, random traffic", round));

    fault_stalls(source, feeder, sink, partner, third, fault, round);
    fault_counters($sformatf("faults, round %0d, staged stalls", round));
  end
  check_all_ports("fault_mix");
  void_tails = 0;
  for (int p = 0; p < NUM_PORTS; p++)
    for (int v = 0; v < NUM_VCS; v++) void_tails += model_packet_count(PACKETS_VOID, p, v);
  $display("FAULTS %0d rounds, %0d branches cut, %0d flushed or optional, %0d end words void",
           FAULT_ROUNDS, model_cut_count(), model_count(COUNT_FLUSHED), void_tails);

  for (int p = 1; p < NUM_PORTS; p++) begin
    port_ctl(p).loosen_on_down = 1'b0;
    port_ctl(p).withhold_pct = 0;
    port_ctl(p).drain_pct = 100;
    port_ctl(p).pace = 1'b1;
  end
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_fault_test(input string name, output bit handled);
  handled = 1'b1;
  case (name)
    "fault_mix": test_fault_mix();
    default:     handled = 1'b0;
  endcase
endtask
