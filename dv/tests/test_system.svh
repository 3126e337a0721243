// ============================================================================
// test_system.svh : reservation, routing-error, source-stall and all-VN tests
// ============================================================================

// Included in grm_tb_top.

localparam int unsigned SYS_VN       = 21;
localparam int unsigned SYS_LATENCY  = 10;
localparam int unsigned SYS_STREAMS  = 5;
localparam int unsigned SYS_SCRUB_BOUND = 2012;

// ============================================================================
// Helpers
// ============================================================================
// VC that carries SYS_VN on port p, a different one on each port
function automatic int sys_vc(input int p);
  return (3 * p + 1) % NUM_VCS;
endfunction

task automatic sys_check_route_counters(input string what);
  logic [31:0] value;
  for (int p = 1; p < NUM_PORTS; p++) begin
    tmo_read_counter(404 + 6 * p, value);
    if (value != 32'(model_route_error_count(p)))
      sb.error($sformatf("%s: routing error counter of port %0d reads %0d, expected %0d", what,
                         p, value, model_route_error_count(p)));
  end
  tmo_check_spills(what);
endtask

// ============================================================================
// mcast_reservation
// ============================================================================
// Five multicast streams of one VN start together in every round. Two take
// the disjoint pairs {2,3} and {4,5}, one lies across them on {3,4}, one
// across the ends on {2,5} and one covers all four ports, so the one across
// the pairs can need a reservation to take both its ports at once.
//
// Every branch is checked against W = MCAST_WAIT + 10 (H + 2) plus the
// unloaded latency. H is the buffer words of the largest packet sent plus
// the cycle a deleting branch waits for the second word. Sources and sinks
// never stall, so a granted packet goes at one word per cycle. A packet
// behind another of its own input VC cannot be accepted before that one has
// left, so its wait runs from the later of its first word in and the last
// word out of the packet before it.
localparam int unsigned SYS_RES_LA = 220;

// Port sets and deletion masks of the five entries
localparam logic [NUM_PORTS-1:0] SYS_RES_PORTS[SYS_STREAMS] = '{
    10'b00_0000_1100, 10'b00_0011_0000, 10'b00_0001_1000, 10'b00_0010_0100, 10'b00_0011_1100};
localparam logic [NUM_PORTS-1:0] SYS_RES_DEL[SYS_STREAMS] = '{
    10'b00_0000_0100, 10'b00_0000_0000, 10'b00_0001_0000, 10'b00_0010_0000, 10'b00_0000_1000};

task automatic sys_reservation_phase(input int unsigned mcast_wait, input int unsigned rounds,
                                     input int unsigned stream_length, output int unsigned waited);
  int sources[SYS_STREAMS] = '{1, 6, 7, 8, 9};
  longint worst_wait, worst_hold, bound, tightest, hold;
  int unsigned largest, checked;

  apb_write(REG_MCAST_WAIT, mcast_wait);
  worst_wait = 0;
  worst_hold = 0;
  tightest = -1;
  checked = 0;
  waited = 0;

  for (int round = 0; round < rounds; round++) begin
    grm_packet streams[SYS_STREAMS][$];
    int entry[SYS_STREAMS];

    for (int q = 2; q <= 5; q++) port_ctl(q).rx_log.delete();

    // each source takes another set every round
    largest = 0;
    for (int s = 0; s < SYS_STREAMS; s++) begin
      entry[s] = (s + round) % SYS_STREAMS;
      for (int k = 0; k < stream_length; k++) begin
        grm_packet pkt;
        // four bytes at least, so that every packet carries its whole tag
        pkt = new_packet(SYS_RES_LA + entry[s], 4 + $urandom_range(116));
        if (pkt.words.size() > largest) largest = pkt.words.size();
        streams[s].push_back(pkt);
      end
    end
    for (int s = 0; s < SYS_STREAMS; s++)
      foreach (streams[s][k]) send(sources[s], sys_vc(sources[s]), streams[s][k]);
    expect_quiet($sformatf("mcast_reservation, wait %0d, round %0d", mcast_wait, round), 100000);

    bound = longint'(mcast_wait) + 10 * (longint'(largest) + 1 + 2);
    if (tightest < 0 || bound < tightest) tightest = bound;
    for (int s = 0; s < SYS_STREAMS; s++) begin
      longint previous_out;
      previous_out = -1;
      foreach (streams[s][k]) begin
        grm_packet pkt;
        longint start, last_out;
        pkt = streams[s][k];
        start = pkt.first_cycle > previous_out ? pkt.first_cycle : previous_out;
        last_out = -1;
        for (int q = 2; q <= 5; q++) begin
          grm_packet got;
          longint wait_cycles;
          if (!SYS_RES_PORTS[entry[s]][q]) continue;
          got = find_received(port_ctl(q), pkt, SYS_RES_DEL[entry[s]][q]);
          if (got == null) begin
            sb.error($sformatf("mcast_reservation: multicast %0d of port %0d (%s) not on port %0d",
                               k, sources[s], pkt.describe(), q));
            continue;
          end
          checked++;
          wait_cycles = got.first_cycle - start;
          if (wait_cycles > worst_wait) worst_wait = wait_cycles;
          if (wait_cycles > longint'(mcast_wait) + SYS_LATENCY) waited++;
          if (wait_cycles > bound + SYS_LATENCY)
            sb.error($sformatf("mcast_reservation: multicast %0d of port %0d left on port %0d %0d cycles after it could go, above W + %0d = %0d (MCAST_WAIT %0d, H %0d)",
                               k, sources[s], q, wait_cycles, SYS_LATENCY, bound + SYS_LATENCY,
                               mcast_wait, largest + 1));
          if (got.last_cycle > last_out) last_out = got.last_cycle;
          hold = got.last_cycle - got.first_cycle + 1;
          if (hold > worst_hold) worst_hold = hold;
        end
        previous_out = last_out;
      end
    end
  end
  $display("MCAST reservation, MCAST_WAIT %0d: %0d branches, %0d waited past MCAST_WAIT, worst wait %0d cycles, smallest W %0d, longest hold seen %0d cycles",
           mcast_wait, checked, waited, worst_wait, tightest, worst_hold);
endtask

task automatic test_mcast_reservation();
  int unsigned waited;

  for (int p = 0; p < NUM_PORTS; p++) cfg_vn(p, sys_vc(p), SYS_VN, 1'b1);
  for (int i = 0; i < SYS_STREAMS; i++)
    cfg_route(SYS_RES_LA + i, int'(SYS_RES_PORTS[i]), MODE_MCAST, int'(SYS_RES_DEL[i]));
  cfg_commit();

  // unpaced sources, so that a granted packet is never waiting for its words
  set_pacing(1'b0);
  for (int q = 2; q <= 5; q++) port_ctl(q).log_rx = 1'b1;

  // at the reset wait some multicasts must have needed a reservation, or
  // the test proves nothing
  sys_reservation_phase(64, 12, 6, waited);
  if (waited == 0)
    sb.error("mcast_reservation: no multicast waited past MCAST_WAIT, so none needed a reservation");
  sys_reservation_phase(8, 6, 6, waited);
  sys_reservation_phase(0, 4, 8, waited);
  set_pacing(1'b1);
endtask

// ============================================================================
// route_error_kinds
// ============================================================================
// Every kind of routing error from several ports and VCs, each followed by a
// good packet on the same VC, with the routing-error and spill counters of
// every port and VC. The parity case comes last, since it forces the live
// route table and leaves the table checker off.
task automatic sys_error_then_good(input int port, input int vc, input int address,
                                   input int nbytes);
  send(port, vc, new_packet(address, nbytes));
  send(port, vc, new_packet(port == 2 ? 3 : 2, 9 + nbytes % 17));
endtask

task automatic test_route_error_kinds();
  localparam int GOOD_SINGLE = 64;
  localparam int GOOD_MCAST  = 65;
  localparam int GOOD_GROUP  = 66;
  localparam int TO_SEVEN    = 67;
  localparam int GROUP_SEVEN = 68;
  localparam int TO_EIGHT    = 69;
  localparam int GROUP_EIGHT = 70;
  route_entry_t [NUM_LOG_ADDRS-1:0] upset;
  int unsigned entries[3] = '{GOOD_SINGLE, GOOD_MCAST, GOOD_GROUP};
  logic [31:0] data;
  longint upset_cycle;

  apb_write(REG_IRQ_MASK, (1 << IRQ_ROUTE) | (1 << IRQ_SPILL));
  cfg_route(GOOD_SINGLE, 1 << 5, MODE_SINGLE, 0);
  cfg_route(GOOD_MCAST, (1 << 4) | (1 << 7), MODE_MCAST, 1 << 7);
  cfg_route(GOOD_GROUP, (1 << 4) | (1 << 7), MODE_GAR, 1 << 4);
  cfg_route(TO_SEVEN, 1 << 7, MODE_SINGLE, 1 << 7);
  cfg_route(GROUP_SEVEN, 1 << 7, MODE_GAR, 0);
  cfg_route(TO_EIGHT, 1 << 8, MODE_SINGLE, 0);
  cfg_route(GROUP_EIGHT, (1 << 8) | (1 << 9), MODE_GAR, 0);

  // empty port sets written in every mode leave the entries invalid
  cfg_route(210, 0, MODE_SINGLE, 0);
  cfg_route(211, 0, MODE_MCAST, 0);
  cfg_route(212, 0, MODE_GAR, 0);
  cfg_commit();
  tmo_check_irq("route_error_kinds, before", IRQ_ROUTE, 1'b0);
  tmo_check_irq("route_error_kinds, before", IRQ_SPILL, 1'b0);

  // invalid path addresses
  for (int address = 10; address < 32; address++)
    sys_error_then_good(1 + address % (NUM_PORTS - 1), (address / 3) % NUM_VCS, address,
                        1 + address);
  expect_quiet("invalid path addresses");

  // logical addresses never written, and entries written empty
  for (int p = 1; p < NUM_PORTS; p++) begin
    sys_error_then_good(p, p % NUM_VCS, 250 + p % 6, 20 + p);
    for (int a = 210; a <= 212; a++) sys_error_then_good(p, (p + a) % NUM_VCS, a, 8 + p);
  end
  expect_quiet("invalid logical addresses and route entries");
  sys_check_route_counters("invalid addresses and entries");

  // No VC of VN 5 on port 7. Single, path and multicast spill, group
  // adaptive skips port 7 and spills when no port is left.
  cfg_vn(7, 5, 0, 1'b0);
  cfg_commit();
  for (int p = 1; p < NUM_PORTS; p++) begin
    if (p == 7) continue;
    sys_error_then_good(p, 5, 7, 12 + p);
    sys_error_then_good(p, 5, TO_SEVEN, 17 + p);
    sys_error_then_good(p, 5, GOOD_MCAST, 30 + p);
    sys_error_then_good(p, 5, GROUP_SEVEN, 5 + p);
    send(p, 5, new_packet(GOOD_GROUP, 40 + p));
  end
  expect_quiet("no output VC in the VN");
  cfg_vn(7, 5, 5, 1'b1);
  cfg_commit();

  // unmapped input VC
  cfg_vn(3, 6, 0, 1'b0);
  cfg_commit();
  for (int i = 0; i < 4; i++) send(3, 6, new_packet(i == 0 ? 5 : (i == 1 ? GOOD_SINGLE :
                                                                 (i == 2 ? GOOD_MCAST : GOOD_GROUP)),
                                                    15 + i));
  send(3, 1, new_packet(6, 20));
  expect_quiet("unmapped input VC");
  cfg_vn(3, 6, 6, 1'b1);
  cfg_commit();

  // destination port disabled, and group adaptive skipping it
  tmo_port_enable(8, 1'b0);
  cfg_commit();
  tmo_wait_ready(8, 1'b0, 100, "route_error_kinds");
  for (int p = 1; p < NUM_PORTS; p++) begin
    if (p == 8) continue;
    sys_error_then_good(p, 2, 8, 11 + p);
    sys_error_then_good(p, 3, TO_EIGHT, 21 + p);
    send(p, 4, new_packet(GROUP_EIGHT, 31 + p));
  end
  expect_quiet("destination disabled");
  tmo_port_enable(8, 1'b1);
  cfg_commit();
  tmo_wait_up(8, 1000, "route_error_kinds");

  sys_check_route_counters("lookup errors");
  tmo_check_irq("route_error_kinds", IRQ_ROUTE, 1'b1);
  tmo_check_irq("route_error_kinds", IRQ_SPILL, 1'b1);
  if (irq !== 1'b1) sb.error("route_error_kinds: irq low with the route interrupt set and enabled");
  apb_write(REG_IRQ_STATUS, (1 << IRQ_ROUTE) | (1 << IRQ_SPILL));
  tmo_check_irq("route_error_kinds, cleared", IRQ_ROUTE, 1'b0);
  if (irq !== 1'b0) sb.error("route_error_kinds: irq high after clearing");

  // Bad parity in live single, multicast and group-adaptive entries, held by
  // force until their packets are gone. The model sees the entries as empty.
  upset = dut.u_cfg.u_tables.live_route;
  foreach (entries[i]) begin
    upset[entries[i]].parity = !upset[entries[i]].parity;
    void'(model_set_route(entries[i], 0, int'(MODE_SINGLE), 0));
  end
  model_commit();
  @(negedge clk);
  $assertoff(0, dut.u_cfg.u_cfg_chk);
  force dut.u_cfg.u_tables.live_route = upset;
  upset_cycle = longint'(tb_cycle);
  for (int p = 1; p < NUM_PORTS; p++)
    foreach (entries[i]) sys_error_then_good(p, (p + i) % NUM_VCS, entries[i], 10 + 7 * i + p);
  expect_quiet("route entries with bad parity");

  // the scrubber sees the same bad parity, so the upset is in the live table,
  // within two walks of the whole table
  while (longint'(tb_cycle) < upset_cycle + longint'(SYS_SCRUB_BOUND)) @(posedge clk);
  apb_read(REG_ERROR, data);
  if (!data[ERR_SCRUB])
    sb.error("route_error_kinds: ERROR.SCRUB not set while live entries have bad parity");
  @(negedge clk);
  release dut.u_cfg.u_tables.live_route;
  cfg_route(GOOD_SINGLE, 1 << 5, MODE_SINGLE, 0);
  cfg_route(GOOD_MCAST, (1 << 4) | (1 << 7), MODE_MCAST, 1 << 7);
  cfg_route(GOOD_GROUP, (1 << 4) | (1 << 7), MODE_GAR, 1 << 4);
  cfg_commit();
  foreach (entries[i]) send(2, 7, new_packet(entries[i], 30));
  expect_quiet("route entries committed again");
  sys_check_route_counters("bad parity");
  tmo_check_irq("route_error_kinds, bad parity", IRQ_ROUTE, 1'b1);
endtask

// ============================================================================
// mixed_all_vns
// ============================================================================
// Random unicast, multicast and group-adaptive traffic in eight phases. The
// VN maps of a phase draw from twelve VNs starting at 8 x phase, so every VN
// carries traffic, and each port holds eight of the twelve, so some routes
// find no VC. Codecs withhold credits at random and links drop at random.
task automatic sys_map_phase(input int phase);
  for (int p = 0; p < NUM_PORTS; p++)
    for (int v = 0; v < NUM_VCS; v++) cfg_vn(p, v, 0, 1'b0);
  for (int p = 0; p < NUM_PORTS; p++) begin
    int order[12];
    foreach (order[i]) order[i] = (8 * phase + i) % NUM_VNS;
    for (int i = 11; i > 0; i--) begin
      int j, t;
      j = $urandom_range(i);
      t = order[i];
      order[i] = order[j];
      order[j] = t;
    end
    for (int v = 0; v < NUM_VCS; v++) cfg_vn(p, v, order[v], 1'b1);
  end
endtask

task automatic sys_random_routes();
  for (int la = 32; la < 256; la++) begin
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
  end
endtask

task automatic test_mixed_all_vns();
  int events;

  events = 0;
  for (int phase = 0; phase < NUM_VNS / NUM_VCS; phase++) begin
    sys_map_phase(phase);
    sys_random_routes();
    cfg_commit();

    for (int p = 1; p < NUM_PORTS; p++) begin
      port_ctl(p).loosen_on_down = 1'b1;
      port_ctl(p).withhold_pct = $urandom_range(50);
      port_ctl(p).drain_pct = 30 + $urandom_range(70);
      port_ctl(p).pace = 1'($urandom_range(1));
      codec_restart(p, 2 + $urandom_range(30));
    end

    for (int i = 0; i < 300; i++) begin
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
      if (i % 60 == 59) repeat ($urandom_range(150)) @(posedge clk);
      if (i % 100 == 99) begin
        link_event(1 + $urandom_range(NUM_PORTS - 2));
        events++;
      end
    end
    expect_quiet($sformatf("mixed_all_vns, phase %0d", phase), 300000);
  end
  check_all_ports("mixed_all_vns");
  $display("MIXED all VNs: %0d link events, %0d flushed or optional", events,
           model_count(COUNT_FLUSHED));

  for (int p = 1; p < NUM_PORTS; p++) begin
    port_ctl(p).loosen_on_down = 1'b0;
    port_ctl(p).withhold_pct = 0;
    port_ctl(p).drain_pct = 100;
    port_ctl(p).pace = 1'b1;
  end
endtask

// ============================================================================
// source_held_words
// ============================================================================
// A multicast whose deleting branch holds one to four credits, from a source
// that sends eight words and stops. How far the free branch may run ahead is
// the switch's choice. While a word waits that no branch has received, the
// source timer must not run, so a branch may be closed only after the free
// branch has carried all eight words, and then both are cut. Otherwise
// nothing is cut, and both branches carry the packet whole once the held
// branch gets credit and the source sends the rest.
task automatic test_source_held_words();
  localparam int SRC  = 1;
  localparam int VC   = 4;
  localparam int FREE = 4;
  localparam int HELD = 6;
  grm_packet pkt;
  int free_vc, free_eeps, cuts;
  longint free_words;
  bit closed;

  cfg_route(50, (1 << FREE) | (1 << HELD), MODE_MCAST, 1 << HELD);
  tmo_set(SRC, TMO_LIMIT, 0);
  cfg_commit();
  free_vc = model_out_vc(SRC, VC, FREE);

  for (int credits = 1; credits <= 4; credits++) begin
    tmo_clog(HELD, credits);
    free_eeps = tmo_eeps[FREE][free_vc];
    free_words = port_ctl(FREE).words_on_vc[free_vc];
    cuts = model_cut_count();

    pkt = new_packet(50, 120);
    send(SRC, VC, tmo_piece(pkt, 0, 8));
    tmo_wait_sent(SRC);
    repeat (TMO_LIMIT + 400) @(posedge clk);
    closed = tmo_eeps[FREE][free_vc] != free_eeps;
    if (closed && port_ctl(FREE).words_on_vc[free_vc] - free_words != 9)
      sb.error($sformatf("source_held_words, %0d credits: port %0d closed after %0d of 8 words, with words no branch had received",
                         credits, FREE, port_ctl(FREE).words_on_vc[free_vc] - free_words - 1));

    send(SRC, VC, tmo_piece(pkt, 8, pkt.words.size() - 8));
    tmo_unclog(HELD);
    expect_quiet($sformatf("source_held_words, %0d credits", credits));
    tmo_check_cuts($sformatf("source_held_words, %0d credits", credits), cuts, closed ? 2 : 0);
    codec_restart(HELD, 32);
  end
  tmo_set(SRC, 0, 0);
  cfg_commit();
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_system_test(input string name, output bit handled);
  handled = 1'b1;
  case (name)
    "mcast_reservation": test_mcast_reservation();
    "route_error_kinds": test_route_error_kinds();
    "mixed_all_vns":     test_mixed_all_vns();
    "source_held_words": test_source_held_words();
    default:             handled = 1'b0;
  endcase
endtask
