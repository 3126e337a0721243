// ============================================================================
// test_mcast.svh : multicast, group adaptive and commit tests
// ============================================================================

// Included in grm_tb_top.

// ============================================================================
// Helpers
// ============================================================================
task automatic starve_vc(input int port, input int vc, input bit on);
  port_ctl(port).starve[vc] = on;
endtask

// Output port among ports whose log holds the packet, or -1
function automatic int delivered_on(input grm_packet sent, input int ports[$],
                                    input bit deleted[$], output grm_packet got);
  foreach (ports[i]) begin
    got = find_received(port_ctl(ports[i]), sent, deleted[i]);
    if (got != null) return ports[i];
  end
  got = null;
  return -1;
endfunction

// ============================================================================
// mcast_overlap
// ============================================================================
// Pairs of multicasts with overlapping sets arrive together while unicast
// streams keep the shared outputs busy. Every branch must leave within the
// bound W = MCAST_WAIT + 10 (H + 2) after the unloaded latency. H is taken
// from the packets sent, never from the switch: the longer of a packet's
// buffer words and its arrival time at line rate, plus one cycle for a
// deleting branch and one for the grant.
function automatic longint overlap_hold(input grm_packet pkt);
  longint paced;
  paced = (longint'(line_slots(pkt.bytes.size())) * PACE_PER_SLOT + PACE_PER_CYCLE - 1) /
          PACE_PER_CYCLE;
  return (paced > pkt.words.size() ? paced : longint'(pkt.words.size())) + 2;
endfunction

task automatic test_mcast_overlap();
  localparam int unsigned MCAST_WAIT = 64;
  localparam int unsigned LATENCY = 10;
  int branch_ports[2][3] = '{'{2, 3, 4}, '{3, 4, 5}};
  bit branch_deleted[2][3] = '{'{1'b1, 1'b0, 1'b0}, '{1'b0, 1'b0, 1'b1}};
  grm_packet pairs[$];
  longint hold, worst_hold, seen_hold, wait_cycles, worst_wait, bound;

  apb_write(REG_MCAST_WAIT, MCAST_WAIT);
  cfg_route(140, (1 << 2) | (1 << 3) | (1 << 4), MODE_MCAST, 1 << 2);
  cfg_route(141, (1 << 3) | (1 << 4) | (1 << 5), MODE_MCAST, 1 << 5);
  cfg_route(142, 1 << 3, MODE_SINGLE, 0);
  cfg_route(143, 1 << 4, MODE_SINGLE, 0);
  cfg_commit();
  for (int q = 2; q <= 5; q++) port_ctl(q).log_rx = 1'b1;

  // together on idle outputs, then against unicast streams on VN 0
  worst_hold = 0;
  for (int round = 0; round < 40; round++) begin
    grm_packet first, second;
    if (round >= 5)
      for (int p = 7; p <= 9; p++)
        for (int k = 0; k < 2; k++) begin
          grm_packet unicast;
          unicast = new_packet(142 + (p + round + k) % 2, 40 + $urandom_range(360));
          if (overlap_hold(unicast) > worst_hold) worst_hold = overlap_hold(unicast);
          send(p, 0, unicast);
        end
    repeat ($urandom_range(300)) @(posedge clk);
    first = new_packet(140, 4 + $urandom_range(200));
    second = new_packet(141, 4 + $urandom_range(200));
    send(1, 0, first);
    send(6, 0, second);
    pairs.push_back(first);
    pairs.push_back(second);
    if (overlap_hold(first) > worst_hold) worst_hold = overlap_hold(first);
    if (overlap_hold(second) > worst_hold) worst_hold = overlap_hold(second);
    if (round < 5) expect_quiet("mcast_overlap, idle outputs");
  end
  expect_quiet("mcast_overlap", 200000);
  bound = longint'(MCAST_WAIT) + 10 * (worst_hold + 2);

  // longest hold of an output VC of VN 0 seen on the branch ports, printed only
  seen_hold = 0;
  for (int q = 2; q <= 5; q++) begin
    grm_port_ctl sink;
    sink = port_ctl(q);
    foreach (sink.rx_log[i]) begin
      grm_packet got;
      got = sink.rx_log[i];
      if (got.vc != 0) continue;
      hold = got.last_cycle - got.first_cycle + 1;
      if (hold > seen_hold) seen_hold = hold;
    end
  end

  worst_wait = 0;
  foreach (pairs[i]) begin
    int which;
    which = i % 2;
    for (int k = 0; k < 3; k++) begin
      grm_packet got;
      got = find_received(port_ctl(branch_ports[which][k]), pairs[i], branch_deleted[which][k]);
      if (got == null) begin
        sb.error($sformatf("multicast %s not found on port %0d", pairs[i].describe(),
                           branch_ports[which][k]));
        continue;
      end
      wait_cycles = got.first_cycle - pairs[i].first_cycle;
      if (wait_cycles > worst_wait) worst_wait = wait_cycles;
      if (wait_cycles > bound + LATENCY)
        sb.error($sformatf("multicast from port %0d left on port %0d %0d cycles after its first word, above W + %0d = %0d",
                           pairs[i].port, branch_ports[which][k], wait_cycles, LATENCY,
                           bound + LATENCY));
    end
  end
  $display("MCAST overlap: worst first word out %0d cycles after the first word in, H %0d (%0d seen), W %0d",
           worst_wait, worst_hold, seen_hold, bound);
endtask

// ============================================================================
// ga_tie
// ============================================================================
// Both ports of a group-adaptive set are held by stalled packets that are
// released in the same cycle while several packets of one input VC wait for
// the set. The pointer moves past each port taken, so the ports alternate.
task automatic test_ga_tie();
  int set_ports[$] = '{3, 4};
  bit deleted[$] = '{1'b0, 1'b1};

  cfg_route(150, (1 << 3) | (1 << 4), MODE_GAR, 1 << 4);
  cfg_commit();
  port_ctl(3).log_rx = 1'b1;
  port_ctl(4).log_rx = 1'b1;

  for (int round = 0; round < 3; round++) begin
    grm_packet waiting[$];
    int last_port;

    starve_vc(3, 2, 1'b1);
    starve_vc(4, 2, 1'b1);
    codec_restart(3, 32);
    codec_restart(4, 32);
    send(5, 2, new_packet(3, 120));
    send(6, 2, new_packet(4, 120));
    repeat (200) @(posedge clk);
    for (int i = 0; i < 6 + round; i++) begin
      waiting.push_back(new_packet(150, 24 + 8 * i));
      send(1, 2, waiting[i]);
    end
    repeat (200) @(posedge clk);
    if (port_ctl(3).packets_received + port_ctl(4).packets_received != 0 && round == 0)
      sb.error("a packet left on a port without credit");

    starve_vc(3, 2, 1'b0);
    starve_vc(4, 2, 1'b0);
    expect_quiet("ga_tie");

    last_port = -1;
    foreach (waiting[i]) begin
      grm_packet got;
      int port;
      port = delivered_on(waiting[i], set_ports, deleted, got);
      if (port < 0) begin
        sb.error($sformatf("group-adaptive packet %0d of round %0d not found on port 3 or 4", i,
                           round));
        continue;
      end
      if (port == last_port)
        sb.error($sformatf("round %0d: group-adaptive packets %0d and %0d both took port %0d with both ports free",
                           round, i - 1, i, port));
      last_port = port;
    end
    port_ctl(3).rx_log.delete();
    port_ctl(4).rx_log.delete();
  end
endtask

// ============================================================================
// vn_remap_open
// ============================================================================
// A long packet on <1,2> to port 3 is held open by a slow sink while the
// input VC and its output VC are moved to other VNs. It must end whole on
// the VC it started on, and the packets behind it use the new tables. The
// routes keep the address byte, so that the test does not depend on header
// deletion.
task automatic test_vn_remap_open();
  grm_packet open_pkt;
  longint commit_cycle;
  longint received_before;

  cfg_route(200, 1 << 3, MODE_SINGLE, 0);
  cfg_route(201, 1 << 4, MODE_SINGLE, 0);
  cfg_commit();
  port_ctl(3).drain_pct = 5;
  codec_restart(3, 4);
  port_ctl(3).log_rx = 1'b1;

  open_pkt = new_packet(200, 1500);
  send(1, 2, open_pkt);
  wait_words_received(3, 10, 5000);

  // <1,2> to VN 40, which port 4 carries on VC 6; <3,2> to VN 41 and VN 2
  // to <3,5>
  cfg_vn(1, 2, 40, 1'b1);
  cfg_vn(4, 6, 40, 1'b1);
  cfg_vn(3, 2, 41, 1'b1);
  cfg_vn(3, 5, 2, 1'b1);
  cfg_commit();
  commit_cycle = longint'(tb_cycle);
  if (port_ctl(3).packets_received != 0)
    sb.error("the open packet ended before the commit, so the test proves nothing");

  received_before = port_ctl(4).packets_received;
  send(1, 2, new_packet(201, 60));
  send(1, 2, new_packet(201, 9));
  send(7, 2, new_packet(200, 50));
  send(8, 2, new_packet(200, 70));
  repeat (2000) @(posedge clk);
  port_ctl(3).drain_pct = 100;
  expect_quiet("vn_remap_open", 100000);

  if (open_pkt.last_cycle <= commit_cycle)
    sb.error("the open packet was wholly sent before the commit");
  if (port_ctl(4).packets_received - received_before != 2)
    sb.error($sformatf("port 4 received %0d packets of VN 40 after the remap, expected 2",
                       port_ctl(4).packets_received - received_before));
endtask

// ============================================================================
// spill_back_to_back
// ============================================================================
// Packets spilled at their lookup (unprogrammed logical address, invalid
// path address, VN without a VC on the port) sit between delivered packets
// of one input VC, and the VC must carry on with the next packet at once.
task automatic test_spill_back_to_back();
  int spilled_before;

  cfg_route(201, 1 << 4, MODE_SINGLE, 0);
  cfg_route(202, 1 << 5, MODE_SINGLE, 0);
  cfg_vn(5, 3, 0, 1'b0);
  cfg_commit();

  spilled_before = model_count(COUNT_SPILLED);
  for (int i = 0; i < 12; i++) begin
    int bad_address;
    bad_address = i % 3 == 0 ? 230 : (i % 3 == 1 ? 15 : 202);
    send(1, 3, new_packet(201, 60 - 4 * i));
    send(1, 3, new_packet(bad_address, 60 + i));
    send(1, 3, new_packet(201, 1 + i));
  end
  expect_quiet("spill_back_to_back");
  if (model_count(COUNT_SPILLED) - spilled_before != 12)
    sb.error($sformatf("model spilled %0d packets, expected 12",
                       model_count(COUNT_SPILLED) - spilled_before));
endtask

// ============================================================================
// mcast_route_commit
// ============================================================================
// A multicast waits past MCAST_WAIT for two output VCs held by stalled
// packets, so it holds a reservation on both. Its route is then moved and
// committed: the multicast is looked up again and leaves on the new ports,
// and the old branch ports must serve unicast once their owners finish.
task automatic test_mcast_route_commit();
  grm_packet mcast, got;
  int rerouted;

  apb_write(REG_MCAST_WAIT, 16);
  cfg_route(160, (1 << 2) | (1 << 3), MODE_MCAST, 0);
  cfg_commit();
  for (int q = 2; q <= 7; q++) port_ctl(q).log_rx = 1'b1;

  starve_vc(2, 0, 1'b1);
  starve_vc(3, 0, 1'b1);
  codec_restart(2, 32);
  codec_restart(3, 32);
  send(4, 0, new_packet(2, 300));
  send(5, 0, new_packet(3, 300));
  repeat (100) @(posedge clk);

  mcast = new_packet(160, 80);
  send(1, 0, mcast);
  repeat (300) @(posedge clk);
  if (port_ctl(2).packets_received != 0 || port_ctl(3).packets_received != 0)
    sb.error("a packet left on a port without credit");

  cfg_route(160, (1 << 6) | (1 << 7), MODE_MCAST, 1 << 7);
  cfg_commit();
  rerouted = model_reroute(1, 0);
  if (rerouted != 2)
    sb.error($sformatf("model routed the waiting multicast again to %0d branches, expected 2",
                       rerouted));
  repeat (500) @(posedge clk);
  if (find_received(port_ctl(6), mcast, 1'b0) == null ||
      find_received(port_ctl(7), mcast, 1'b1) == null)
    sb.error("multicast not on ports 6 and 7 within 500 cycles of the commit, with both idle");

  // old branches, from other inputs and from the multicast's own
  starve_vc(2, 0, 1'b0);
  starve_vc(3, 0, 1'b0);
  for (int i = 0; i < 4; i++) begin
    send(8, 0, new_packet(2, 40 + i));
    send(9, 0, new_packet(3, 30 + i));
    send(1, 0, new_packet(2 + i % 2, 20 + i));
  end
  expect_quiet("mcast_route_commit, unicast to the old branches", 20000);
endtask

// ============================================================================
// mcast_eep
// ============================================================================
// EEP in a multicast: as the packet's end marker at every position, from a
// framing error in a middle word, and from the input link dropping in
// mid-packet. Every branch must carry it, the deleting one included.
task automatic test_mcast_eep();
  grm_packet pkt;
  int closed_before;

  cfg_route(170, (1 << 2) | (1 << 3) | (1 << 9), MODE_MCAST, 1 << 3);
  cfg_commit();

  for (int nbytes = 1; nbytes <= 17; nbytes++) begin
    pkt = new_packet(170, nbytes);
    pkt.end_marker = CTRL_EEP;
    pkt.build_words();
    send(1, nbytes % NUM_VCS, pkt);
    send(1, nbytes % NUM_VCS, new_packet(170, 20));
  end
  expect_quiet("mcast_eep, end marker");

  pkt = new_packet(170, 60);
  pkt.set_byte(3, 2, 1'b1, 8'h07);
  send(4, 1, pkt);
  send(4, 1, new_packet(170, 25));
  expect_quiet("mcast_eep, framing error");

  closed_before = model_count(COUNT_CLOSED);
  send(5, 2, new_packet(170, 1200));
  wait_words_sent(5, 40, 4000);
  port_ctl(5).link_req = 1'b0;
  repeat (60) @(posedge clk);
  port_ctl(5).link_req = 1'b1;
  wait_port_up(5);
  send(5, 2, new_packet(170, 30));
  expect_quiet("mcast_eep, input link lost");
  if (model_count(COUNT_CLOSED) - closed_before != 1)
    sb.error($sformatf("model closed %0d packets at the link loss, expected 1",
                       model_count(COUNT_CLOSED) - closed_before));
endtask

// ============================================================================
// mixed_traffic
// ============================================================================
// Unicast, multicast and group-adaptive traffic between all nine codec ports
// on random VN maps, with random backpressure and link losses. A branch to a
// port that loses its link may or may not arrive, and the model accepts both.
task automatic link_event(input int port);
  model_set_uncertain(port, 1);
  port_ctl(port).link_req = 1'b0;
  repeat (20 + $urandom_range(200)) @(posedge clk);
  port_ctl(port).link_req = 1'b1;
  wait_port_up(port, 5000);
  model_set_uncertain(port, 0);
endtask

task automatic test_mixed_traffic();
  int pool[12];
  int events;

  foreach (pool[i]) pool[i] = 5 * i + 2;
  for (int p = 0; p < NUM_PORTS; p++)
    for (int v = 0; v < NUM_VCS; v++) cfg_vn(p, v, 0, 1'b0);
  for (int p = 0; p < NUM_PORTS; p++) begin
    int order[12];
    foreach (order[i]) order[i] = pool[i];
    for (int i = 11; i > 0; i--) begin
      int j, t;
      j = $urandom_range(i);
      t = order[i];
      order[i] = order[j];
      order[j] = t;
    end
    for (int v = 0; v < NUM_VCS; v++) cfg_vn(p, v, order[v], 1'b1);
  end

  // a third each of single, multicast and group-adaptive entries
  for (int la = 32; la < 256; la++) begin
    int kind, ports, del;
    kind = $urandom_range(2);
    if (kind == 0) begin
      ports = 1 << (1 + $urandom_range(NUM_PORTS - 2));
      cfg_route(la, ports, MODE_SINGLE, $urandom_range(1) != 0 ? ports : 0);
    end else begin
      ports = 0;
      while ($countones(ports) < 2) ports = $urandom_range(10'h3FE) & 10'h3FE;
      del = $urandom_range(10'h3FF) & ports;
      cfg_route(la, ports, kind == 1 ? MODE_MCAST : MODE_GAR, del);
    end
  end
  cfg_commit();

  for (int p = 1; p < NUM_PORTS; p++) begin
    port_ctl(p).loosen_on_down = 1'b1;
    port_ctl(p).withhold_pct = $urandom_range(50);
    port_ctl(p).drain_pct = 30 + $urandom_range(70);
    port_ctl(p).pace = 1'($urandom_range(1));
    codec_restart(p, 2 + $urandom_range(30));
  end

  events = 0;
  for (int i = 0; i < 2000; i++) begin
    int address, nbytes, pick;
    pick = $urandom_range(99);
    if (pick < 30) address = 1 + $urandom_range(NUM_PORTS - 2);
    else if (pick < 97) address = 32 + $urandom_range(223);
    else address = 10 + $urandom_range(21);
    pick = $urandom_range(99);
    if (pick < 10) nbytes = 1 + $urandom_range(2);
    else if (pick < 80) nbytes = 1 + $urandom_range(40);
    else nbytes = 41 + $urandom_range(300);
    send(1 + $urandom_range(NUM_PORTS - 2), $urandom_range(NUM_VCS - 1),
         new_packet(address, nbytes));
    if (i % 100 == 99) repeat ($urandom_range(200)) @(posedge clk);
    if (i % 250 == 249) begin
      link_event(1 + $urandom_range(NUM_PORTS - 2));
      events++;
    end
  end
  expect_quiet("mixed_traffic", 600000);
  check_all_ports("mixed_traffic");
  $display("MIXED %0d link events, %0d flushed or optional", events, model_count(COUNT_FLUSHED));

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
task automatic run_mcast_test(input string name, output bit handled);
  handled = 1'b1;
  case (name)
    "mcast_overlap":      test_mcast_overlap();
    "ga_tie":             test_ga_tie();
    "vn_remap_open":      test_vn_remap_open();
    "mcast_route_commit": test_mcast_route_commit();
    "mcast_eep":          test_mcast_eep();
    "spill_back_to_back": test_spill_back_to_back();
    "mixed_traffic":      test_mixed_traffic();
    default:              handled = 1'b0;
  endcase
endtask
