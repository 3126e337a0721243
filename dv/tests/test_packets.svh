// ============================================================================
// test_packets.svh : packet tests of the switch
// ============================================================================

// Included in grm_tb_top.

// ============================================================================
// Helpers
// ============================================================================
int unsigned packet_tag = 1;

function automatic grm_packet new_packet(input int unsigned address, input int unsigned nbytes);
  return make_packet(address, nbytes, packet_tag++);
endfunction

function automatic void set_pacing(input bit enable);
  for (int p = 1; p < NUM_PORTS; p++) port_ctl(p).pace = enable;
endfunction

// Credits restart from zero, so a new codec buffer depth holds from here on.
task automatic codec_restart(input int port, input int unsigned depth);
  port_ctl(port).link_req = 1'b0;
  repeat (20) @(posedge clk);
  port_ctl(port).set_depth(depth);
  port_ctl(port).link_req = 1'b1;
  wait_port_up(port);
endtask

task automatic wait_port_up(input int port, input int unsigned timeout = 1000);
  for (int unsigned c = 0; c < timeout; c++) begin
    @(posedge clk);
    if (port_ready[port] === 1'b1 && link_up[port] === 1'b1) begin
      repeat (40) @(posedge clk);
      return;
    end
  end
  sb.error($sformatf("port %0d not up %0d cycles after link_up", port, timeout));
endtask

task automatic expect_quiet(input string what, input int unsigned timeout = 50000);
  wait_quiet(timeout);
  if (model_expect_count() != 0) begin
    void'(model_unmatched_report(10));
    sb.error($sformatf("%s: %0d packet(s) still expected after %0d cycles", what,
                       model_expect_count(), timeout));
  end
endtask

// Every port maps its eight VCs onto the VNs in vns, VC v of port p taking
// vns[(v + p) % 8]. Unmapping first keeps each write legal.
task automatic map_vns(input int vns[NUM_VCS]);
  for (int p = 0; p < NUM_PORTS; p++)
    for (int v = 0; v < NUM_VCS; v++) cfg_vn(p, v, 0, 1'b0);
  for (int p = 0; p < NUM_PORTS; p++)
    for (int v = 0; v < NUM_VCS; v++) cfg_vn(p, v, vns[(v + p) % NUM_VCS], 1'b1);
  cfg_commit();
endtask

// Every codec port, the internal stream port included, sent and received
function automatic void check_all_ports(input string what);
  for (int p = 1; p < NUM_PORTS; p++)
    if (port_ctl(p).packets_sent == 0 || port_ctl(p).packets_received == 0)
      sb.error($sformatf("%s: port %0d sent %0d and received %0d packets", what, p,
                         port_ctl(p).packets_sent, port_ctl(p).packets_received));
endfunction

// Logged packet whose bytes are those of a sent packet
function automatic grm_packet find_received(grm_port_ctl ctl, grm_packet sent, bit deleted);
  foreach (ctl.rx_log[i]) begin
    grm_packet got;
    got = ctl.rx_log[i];
    if (got.bytes.size() + int'(deleted) != sent.bytes.size()) continue;
    if (got.bytes == sent.bytes[int'(deleted):$]) return got;
  end
  return null;
endfunction

// ============================================================================
// path_unicast
// ============================================================================
task automatic test_path_unicast();
  int vc_of[NUM_PORTS];

  // one VN, carried by a different VC on each port
  for (int p = 0; p < NUM_PORTS; p++) begin
    vc_of[p] = (3 * p + 1) % NUM_VCS;
    cfg_vn(p, vc_of[p], 21, 1'b1);
  end
  cfg_commit();

  for (int round = 0; round < 3; round++)
    for (int p = 1; p < NUM_PORTS; p++)
      for (int q = 1; q < NUM_PORTS; q++)
        send(p, vc_of[p], new_packet(q, 1 + $urandom_range(40)));
  expect_quiet("path_unicast");
endtask

// ============================================================================
// logical_unicast
// ============================================================================
task automatic test_logical_unicast();
  logic [31:0] data;

  // LA 32+q keeps the address byte, LA 64+q deletes it
  for (int q = 1; q < NUM_PORTS; q++) begin
    cfg_route(32 + q, 1 << q, MODE_SINGLE, 0);
    cfg_route(64 + q, 1 << q, MODE_SINGLE, 1 << q);
  end
  cfg_commit();

  apb_read(WIN_ROUTE + 16'(4 * 66), data);
  if (data != {6'd0, 10'(1 << 2), 4'd0, 12'(1 << 2)})
    sb.error($sformatf("ROUTE[66] reads 0x%08h", data));

  // every end-marker position, with and without deletion, from every port
  for (int p = 1; p < NUM_PORTS; p++)
    for (int nbytes = 1; nbytes <= 17; nbytes++) begin
      int q;
      q = 1 + ((p + nbytes) % (NUM_PORTS - 1));
      send(p, nbytes % NUM_VCS, new_packet(32 + q, nbytes));
      send(p, (nbytes + 3) % NUM_VCS, new_packet(64 + q, nbytes));
    end
  expect_quiet("logical_unicast");

  // address-only packets on every port
  for (int p = 1; p < NUM_PORTS; p++) begin
    send(p, 0, new_packet(32 + p, 1));
    send(p, 0, new_packet(64 + p, 1));
    send(p, 0, new_packet(p, 1));
  end
  expect_quiet("address-only packets");

  // unprogrammed entry and invalid path address are spilled, and the VC
  // carries on with the next packet
  for (int p = 1; p < NUM_PORTS; p++) begin
    send(p, 2, new_packet(200, 20));
    send(p, 2, new_packet(10 + p, 9));
    send(p, 2, new_packet(32 + p, 12));
  end
  expect_quiet("spilled packets");
  if (model_count(COUNT_SPILLED) != 2 * (NUM_PORTS - 1))
    sb.error($sformatf("model spilled %0d packets, expected %0d", model_count(COUNT_SPILLED),
                       2 * (NUM_PORTS - 1)));

  // a deletion mask rewritten and committed applies to the next packets
  for (int q = 1; q < NUM_PORTS; q++) cfg_route(32 + q, 1 << q, MODE_SINGLE, 1 << q);
  cfg_commit();
  for (int p = 1; p < NUM_PORTS; p++)
    for (int nbytes = 8; nbytes <= 10; nbytes++)
      send(p, 5, new_packet(32 + 1 + (p % (NUM_PORTS - 1)), nbytes));
  expect_quiet("deletion after commit");

  // one busy output VC handed straight between deleted and whole packets
  for (int nbytes = 1; nbytes <= 17; nbytes++)
    for (int p = 1; p < NUM_PORTS - 1; p++)
      send(p, 0, new_packet((p + nbytes) % 2 != 0 ? 64 + 9 : 32 + 9, nbytes));
  expect_quiet("deleted and whole packets on one output VC");
endtask

// ============================================================================
// several_vns
// ============================================================================
task automatic test_several_vns();
  int vns[NUM_VCS] = '{3, 10, 17, 24, 31, 38, 45, 52};

  map_vns(vns);

  // all eight VCs of every port busy at once, words interleaved
  for (int round = 0; round < 6; round++)
    for (int p = 1; p < NUM_PORTS; p++)
      for (int v = 0; v < NUM_VCS; v++)
        send(p, v, new_packet(1 + $urandom_range(NUM_PORTS - 2), 8 + $urandom_range(56)));
  expect_quiet("several_vns");

  // a VN left without a VC on one port spills what is sent to that port
  cfg_vn(7, 0, 0, 1'b0);
  cfg_commit();
  for (int p = 1; p < NUM_PORTS; p++)
    for (int v = 0; v < NUM_VCS; v++) send(p, v, new_packet(7, 16));
  expect_quiet("several_vns, one VC unmapped");
  if (model_count(COUNT_SPILLED) != NUM_PORTS - 1)
    sb.error($sformatf("model spilled %0d packets, expected %0d", model_count(COUNT_SPILLED),
                       NUM_PORTS - 1));
endtask

// ============================================================================
// back_to_back
// ============================================================================
// Packets on one input VC follow each other to different outputs while one
// output has no credit. The packet behind the starved one must wait for its
// tail, and other inputs must still reach the free outputs.
task automatic test_back_to_back();
  grm_port_ctl starved;
  grm_packet first, second, third, other;
  longint received_before;

  starved = port_ctl(2);
  starved.log_rx = 1'b1;
  port_ctl(3).log_rx = 1'b1;
  for (int v = 0; v < NUM_VCS; v++) starved.starve[v] = 1'b1;
  codec_restart(2, 32);

  // starved output first
  first  = new_packet(2, 160);
  second = new_packet(3, 40);
  third  = new_packet(4, 24);
  send(1, 0, first);
  send(1, 0, second);
  send(1, 0, third);
  other = new_packet(3, 24);
  send(5, 0, other);

  received_before = port_ctl(3).packets_received;
  repeat (400) @(posedge clk);
  if (port_ctl(3).packets_received != received_before + 1)
    sb.error($sformatf("port 3 received %0d packets while port 2 starved, expected 1",
                       port_ctl(3).packets_received - received_before));
  if (port_ctl(2).packets_received != 0)
    sb.error("starved port 2 received a packet without credit");

  for (int v = 0; v < NUM_VCS; v++) starved.starve[v] = 1'b0;
  expect_quiet("back_to_back, starved first");
  begin
    grm_packet head_out, tail_out;
    head_out = find_received(port_ctl(3), second, 1'b1);
    tail_out = find_received(starved, first, 1'b1);
    if (head_out != null && tail_out != null && head_out.first_cycle <= tail_out.last_cycle)
      sb.error($sformatf("next packet left in cycle %0d, before the tail of the starved one in %0d",
                         head_out.first_cycle, tail_out.last_cycle));
  end

  // starved output in the middle of a run
  for (int v = 0; v < NUM_VCS; v++) starved.starve[v] = 1'b1;
  codec_restart(2, 32);
  for (int i = 0; i < 4; i++) begin
    send(6, 3, new_packet(3, 17 + 8 * i));
    send(6, 3, new_packet(2, 9 + 8 * i));
    send(6, 3, new_packet(4, 30));
  end
  repeat (300) @(posedge clk);
  for (int v = 0; v < NUM_VCS; v++) starved.starve[v] = 1'b0;
  expect_quiet("back_to_back, starved in a run");

  // starved by a small, slow codec rather than none at all
  starved.withhold_pct = 90;
  codec_restart(2, 2);
  for (int i = 0; i < 12; i++) begin
    send(7, 1, new_packet(2, 40 + i));
    send(7, 1, new_packet(5, 40 + i));
    send(8, 1, new_packet(5, 33));
  end
  expect_quiet("back_to_back, slow output", 100000);
  starved.withhold_pct = 0;

  // A multicast whose branch to port 2 starves holds its input VC, so the
  // packet behind it to the internal stream port waits for that tail.
  cfg_route(190, (1 << 2) | (1 << 9), MODE_MCAST, 1 << 2);
  cfg_commit();
  port_ctl(9).log_rx = 1'b1;
  for (int v = 0; v < NUM_VCS; v++) starved.starve[v] = 1'b1;
  codec_restart(2, 32);
  first  = new_packet(190, 200);
  second = new_packet(9, 40);
  third  = new_packet(3, 24);
  send(1, 6, first);
  send(1, 6, second);
  send(1, 6, third);
  repeat (400) @(posedge clk);
  if (find_received(port_ctl(9), second, 1'b1) != null)
    sb.error("packet behind a multicast with a starved branch left before the multicast's tail");
  for (int v = 0; v < NUM_VCS; v++) starved.starve[v] = 1'b0;
  expect_quiet("back_to_back, multicast with a starved branch");
  begin
    grm_packet head_out, tail_out;
    head_out = find_received(port_ctl(9), second, 1'b1);
    tail_out = find_received(starved, first, 1'b1);
    if (head_out != null && tail_out != null && head_out.first_cycle <= tail_out.last_cycle)
      sb.error($sformatf("next packet left in cycle %0d, before the multicast's tail on port 2 in %0d",
                         head_out.first_cycle, tail_out.last_cycle));
  end
endtask

// ============================================================================
// one_credit
// ============================================================================
task automatic set_sink_timeout(input int port, input int unsigned cycles);
  apb_write(WIN_TIMEOUT + 16'(8 * port + 4), cycles);
endtask

// One credit per VC at the codec, with deletion. A deleted head takes no
// credit, and with the sink timer armed no healthy packet may be cut.
task automatic test_one_credit();
  for (int q = 2; q <= 4; q++) begin
    codec_restart(q, 1);
    set_sink_timeout(q, 64);
  end
  cfg_commit();

  // one word, two words ending at byte 0, three words ending at byte 0
  for (int p = 5; p <= 7; p++)
    for (int nbytes = 1; nbytes <= 16; nbytes++) begin
      if (nbytes > 8 && nbytes < 16) continue;
      send(p, nbytes % NUM_VCS, new_packet(2, nbytes));
      send(p, (nbytes + 1) % NUM_VCS, new_packet(3, nbytes));
    end
  expect_quiet("one_credit, deleted, tail at byte 0", 100000);

  // whole packets of every size through a slow single-credit codec
  for (int q = 2; q <= 4; q++) cfg_route(40 + q, 1 << q, MODE_SINGLE, 0);
  cfg_commit();
  port_ctl(4).drain_pct = 30;
  for (int nbytes = 1; nbytes <= 24; nbytes++) begin
    send(1, 0, new_packet(44, nbytes));
    send(8, 0, new_packet(44, nbytes));
  end
  expect_quiet("one_credit, whole packets, slow codec", 100000);
  port_ctl(4).drain_pct = 100;

  // A deleted tail past byte 0 needs two credits in consecutive slots. The
  // sink timer is disarmed so that a stuck tail shows as a missing packet.
  for (int q = 2; q <= 4; q++) set_sink_timeout(q, 0);
  cfg_commit();
  for (int nbytes = 9; nbytes <= 23; nbytes++) begin
    if (nbytes == 16) continue;
    send(5, 0, new_packet(2, nbytes));
    send(6, 0, new_packet(3, nbytes));
  end
  expect_quiet("one_credit, deleted, tail past byte 0", 20000);
endtask

// ============================================================================
// random_traffic
// ============================================================================
task automatic test_random_traffic();
  int pool[12];
  int la_ports[256];

  // each port carries eight of twelve VNs, so some pairs share no VN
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

  // random single routes over half the logical addresses
  for (int la = 32; la < 256; la++) begin
    la_ports[la] = 0;
    if ($urandom_range(1) != 0) begin
      int q;
      q = 1 + $urandom_range(NUM_PORTS - 2);
      la_ports[la] = q;
      cfg_route(la, 1 << q, MODE_SINGLE, $urandom_range(1) != 0 ? (1 << q) : 0);
    end
  end
  cfg_commit();

  // random backpressure
  for (int p = 1; p < NUM_PORTS; p++) begin
    port_ctl(p).withhold_pct = $urandom_range(60);
    port_ctl(p).drain_pct = 20 + $urandom_range(80);
    port_ctl(p).pace = 1'($urandom_range(1));
    codec_restart(p, 2 + $urandom_range(30));
  end

  for (int i = 0; i < 1500; i++) begin
    int p, v, address, nbytes, pick;
    p = 1 + $urandom_range(NUM_PORTS - 2);
    v = $urandom_range(NUM_VCS - 1);
    pick = $urandom_range(99);
    if (pick < 45) address = 1 + $urandom_range(NUM_PORTS - 2);
    else if (pick < 95) address = 32 + $urandom_range(223);
    else address = 10 + $urandom_range(21);
    pick = $urandom_range(99);
    if (pick < 10) nbytes = 1 + $urandom_range(2);
    else if (pick < 80) nbytes = 1 + $urandom_range(40);
    else nbytes = 41 + $urandom_range(300);
    send(p, v, new_packet(address, nbytes));
    if (i % 100 == 99) repeat ($urandom_range(200)) @(posedge clk);
  end
  expect_quiet("random_traffic", 400000);
  check_all_ports("random_traffic");

  for (int p = 1; p < NUM_PORTS; p++) begin
    port_ctl(p).withhold_pct = 0;
    port_ctl(p).drain_pct = 100;
    port_ctl(p).pace = 1'b1;
  end
endtask

// ============================================================================
// reset_mid_traffic
// ============================================================================
task automatic test_reset_mid_traffic();
  logic [31:0] data;
  bit err;
  grm_packet first;

  for (int i = 0; i < 300; i++)
    send(1 + $urandom_range(NUM_PORTS - 2), $urandom_range(NUM_VCS - 1),
         new_packet(1 + $urandom_range(NUM_PORTS - 2), 1 + $urandom_range(120)));
  repeat (400) @(posedge clk);
  tb_reset(6);

  // table write and packet in the first cycle after reset
  first = new_packet(2, 20);
  send(1, 4, first);
  apb.write(WIN_ROUTE + 16'(4 * 77), {6'd0, 10'(1 << 6), 4'd0, 12'(1 << 6)}, 4'hF, err);
  if (err) sb.error("first APB write after reset answered with PSLVERR");
  void'(model_set_route(77, 1 << 6, int'(MODE_SINGLE), 1 << 6));
  apb_read(WIN_ROUTE + 16'(4 * 77), data);
  if (data != {6'd0, 10'(1 << 6), 4'd0, 12'(1 << 6)})
    sb.error($sformatf("ROUTE[77] after reset reads 0x%08h", data));
  cfg_commit();

  expect_quiet("reset_mid_traffic", 200000);
  if (first.first_cycle < 0) sb.error("packet queued at reset release was never sent");

  // the table written after reset is in use
  for (int p = 1; p < NUM_PORTS; p++) send(p, p % NUM_VCS, new_packet(77, 30));
  expect_quiet("route written after reset");

  // a second reset during a burst of long packets
  for (int p = 1; p < NUM_PORTS; p++)
    for (int v = 0; v < NUM_VCS; v++) send(p, v, new_packet(1 + (p + v) % (NUM_PORTS - 1), 200));
  repeat (150) @(posedge clk);
  tb_reset(1);
  wait_ports_ready();
  expect_quiet("after second reset", 200000);
endtask

// ============================================================================
// link_down
// ============================================================================
task automatic wait_words_sent(input int port, input longint words, input int unsigned timeout);
  longint start;
  start = port_ctl(port).words_sent;
  for (int unsigned c = 0; c < timeout; c++) begin
    @(posedge clk);
    if (port_ctl(port).words_sent - start >= words) return;
  end
  sb.error($sformatf("port %0d sent fewer than %0d words in %0d cycles", port, words, timeout));
endtask

task automatic wait_words_received(input int port, input longint words,
                                   input int unsigned timeout);
  longint start;
  start = port_ctl(port).words_received;
  for (int unsigned c = 0; c < timeout; c++) begin
    @(posedge clk);
    if (port_ctl(port).words_received - start >= words) return;
  end
  sb.error($sformatf("port %0d received fewer than %0d words in %0d cycles", port, words,
                     timeout));
endtask

task automatic test_link_down();
  cfg_route(100, (1 << 5) | (1 << 7), MODE_MCAST, 1 << 7);
  cfg_route(101, (1 << 5) | (1 << 7), MODE_GAR, 0);
  cfg_route(102, 1 << 3, MODE_SINGLE, 0);
  cfg_commit();

  // input side, two packets cut in the middle end with EEP
  send(1, 0, new_packet(2, 400));
  send(1, 1, new_packet(102, 400));
  wait_words_sent(1, 30, 2000);
  port_ctl(1).link_req = 1'b0;
  repeat (60) @(posedge clk);
  if (model_count(COUNT_CLOSED) != 2)
    sb.error($sformatf("model closed %0d packets at link loss, expected 2",
                       model_count(COUNT_CLOSED)));
  port_ctl(1).link_req = 1'b1;
  wait_port_up(1);
  send(1, 0, new_packet(2, 33));
  send(1, 1, new_packet(102, 17));
  expect_quiet("link_down, input side");

  // output side, the branch is closed without EEP and the rest is dropped
  port_ctl(5).drain_pct = 10;
  codec_restart(5, 4);
  send(4, 2, new_packet(5, 600));
  wait_words_received(5, 6, 4000);
  port_ctl(5).link_req = 1'b0;
  repeat (40) @(posedge clk);

  // with port 5 down a unicast is spilled, a multicast loses that branch and
  // group adaptive takes the other port
  send(6, 0, new_packet(5, 50));
  send(6, 1, new_packet(100, 50));
  send(6, 2, new_packet(101, 50));
  wait_quiet(20000);
  if (model_count(COUNT_FLUSHED) != 1)
    sb.error($sformatf("model flushed %0d packets at port 5, expected 1",
                       model_count(COUNT_FLUSHED)));

  port_ctl(5).drain_pct = 100;
  port_ctl(5).link_req = 1'b1;
  wait_port_up(5);
  if (port_ctl(5).words_ignored != 0)
    $display("link_down: port 5 ignored %0d words while down", port_ctl(5).words_ignored);

  // after the link returns every path to port 5 works again
  send(4, 2, new_packet(5, 64));
  send(6, 0, new_packet(5, 50));
  send(6, 1, new_packet(100, 50));
  send(6, 2, new_packet(101, 50));
  send(8, 3, new_packet(5, 9));
  expect_quiet("link_down, after return");
endtask

// ============================================================================
// latency
// ============================================================================
task automatic measure_latency(input int src, input int address, input int dst,
                               output longint cycles);
  grm_packet pkt;
  longint received_before;
  received_before = port_ctl(dst).packets_received;
  pkt = new_packet(address, 24);
  send(src, 0, pkt);
  wait_quiet(5000, 20);
  if (port_ctl(dst).packets_received != received_before + 1) begin
    sb.error($sformatf("latency packet %0d -> %0d not received", src, dst));
    cycles = -1;
    return;
  end
  cycles = port_ctl(dst).last_received.first_cycle - pkt.first_cycle;
endtask

task automatic test_latency();
  longint worst_plain, worst_deleted, cycles;

  set_pacing(1'b0);
  for (int q = 1; q < NUM_PORTS; q++) cfg_route(32 + q, 1 << q, MODE_SINGLE, 0);
  cfg_commit();
  repeat (50) @(posedge clk);

  worst_plain = 0;
  worst_deleted = 0;
  for (int p = 1; p < NUM_PORTS; p++) begin
    int q;
    q = 1 + (p % (NUM_PORTS - 1));
    measure_latency(p, 32 + q, q, cycles);
    if (cycles > worst_plain) worst_plain = cycles;
    measure_latency(p, q, q, cycles);
    if (cycles > worst_deleted) worst_deleted = cycles;
  end
  $display("LATENCY unicast %0d cycles", worst_plain);
  $display("LATENCY deleted %0d cycles", worst_deleted);
  if (worst_plain > 10) sb.error($sformatf("unicast latency %0d cycles, above 10", worst_plain));
  if (worst_deleted > 10)
    sb.error($sformatf("deleted latency %0d cycles, above 10", worst_deleted));
  set_pacing(1'b1);
endtask

// ============================================================================
// address_only
// ============================================================================
// A packet of its address byte alone leaves a deleting branch as a word with
// only the end marker at byte 0, and a keeping branch whole, on every mode.
task automatic test_address_only();
  grm_port_ctl sink;
  int empties, expected_empties;

  cfg_route(180, 1 << 4, MODE_SINGLE, 1 << 4);
  cfg_route(181, (1 << 2) | (1 << 4) | (1 << 9), MODE_MCAST, (1 << 4) | (1 << 9));
  cfg_route(182, (1 << 5) | (1 << 6), MODE_GAR, (1 << 5) | (1 << 6));
  cfg_route(183, 1 << 4, MODE_SINGLE, 0);
  cfg_commit();
  port_ctl(4).log_rx = 1'b1;

  expected_empties = 0;
  for (int p = 1; p < NUM_PORTS; p++) begin
    int addresses[5];
    addresses = '{1 + p % (NUM_PORTS - 1), 180, 181, 182, 183};
    foreach (addresses[k]) begin
      grm_packet pkt;
      send(p, k, new_packet(addresses[k], 1));
      pkt = new_packet(addresses[k], 1);
      pkt.end_marker = CTRL_EEP;
      pkt.build_words();
      send(p, k, pkt);
      send(p, k, new_packet(addresses[k], 12));
      if (addresses[k] == 4 || addresses[k] == 180 || addresses[k] == 181) expected_empties += 2;
    end
  end
  expect_quiet("address_only");

  empties = 0;
  sink = port_ctl(4);
  foreach (sink.rx_log[i]) if (sink.rx_log[i].bytes.size() == 0) empties++;
  if (empties != expected_empties)
    sb.error($sformatf("port 4 delivered %0d empty packets, expected %0d", empties,
                       expected_empties));
endtask

// ============================================================================
// equal_words
// ============================================================================
// Two inputs send address-only packets to one deleting output VC, where each
// leaves as a word holding EOP alone. Input a's packet waits behind a short
// packet that waits in turn for an output VC held by a long packet to a
// starved sink, so input b's address-only packet and the longer packet
// behind it leave first, and a's equal word comes last. The first EOP word
// is b's, and giving it to a would put b's longer packet ahead of b's own
// address-only packet. Both input orders are run.
//
// Input a's address-only packet must not take the output VC before b's
// packets, so the stimulus relies on a VC being looked up only once the
// packet ahead has its output VCs. The order on the output is checked.
task automatic test_equal_words();
  localparam int STALL  = 5;
  localparam int OUT    = 9;
  localparam int VC     = 4;
  localparam int HOLDER = 7;
  int inputs[2][2] = '{'{2, 3}, '{6, 3}};
  grm_port_ctl sink, stalled;
  int stall_vc, held;

  sink = port_ctl(OUT);
  stalled = port_ctl(STALL);
  sink.log_rx = 1'b1;
  held = model_count(COUNT_EQUAL);
  foreach (inputs[round]) begin
    int a, b;
    grm_packet longer;
    a = inputs[round][0];
    b = inputs[round][1];
    stall_vc = model_out_vc(a, VC, STALL);
    sink.rx_log.delete();

    stalled.starve[stall_vc] = 1'b1;
    send(HOLDER, VC, new_packet(STALL, 600));
    repeat (300) @(posedge clk);
    send(a, VC, new_packet(STALL, 40));
    send(a, VC, new_packet(OUT, 1));
    repeat (300) @(posedge clk);
    send(b, VC, new_packet(OUT, 1));
    longer = new_packet(OUT, 20);
    send(b, VC, longer);
    wait_words_received(OUT, 4, 2000);
    repeat (100) @(posedge clk);
    stalled.starve[stall_vc] = 1'b0;
    expect_quiet($sformatf("equal_words, inputs %0d and %0d", a, b));

    // the stimulus must have put the longer packet between the equal words
    if (sink.rx_log.size() != 3 || sink.rx_log[0].bytes.size() != 0 ||
        sink.rx_log[1].bytes.size() != longer.bytes.size() - 1 ||
        sink.rx_log[2].bytes.size() != 0)
      sb.error($sformatf("equal_words, inputs %0d and %0d: port %0d did not deliver EOP alone, the longer packet and EOP alone (%0d packets)",
                         a, b, OUT, sink.rx_log.size()));
  end
  if (model_count(COUNT_EQUAL) - held < 2)
    sb.error($sformatf("equal_words: the model held %0d equal words, expected one per round",
                       model_count(COUNT_EQUAL) - held));
  sink.log_rx = 1'b0;
endtask

// ============================================================================
// deleted_handover
// ============================================================================
// Deleted packets of every end-marker position share output VC 0 of the
// internal stream port with whole packets from other inputs, while the other
// seven VCs keep that port busy. The output VC passes straight from a deleted
// tail to the next owner.
task automatic test_deleted_handover();
  cfg_route(73, 1 << 9, MODE_SINGLE, 1 << 9);
  cfg_route(74, 1 << 9, MODE_SINGLE, 0);
  cfg_commit();

  for (int pass = 0; pass < 2; pass++) begin
    port_ctl(9).withhold_pct = pass * 30;
    for (int order = 0; order < 2; order++)
      for (int nbytes = 1; nbytes <= 24; nbytes++) begin
        for (int k = 0; k < 3; k++)
          send(6 + k, 1 + (nbytes + k) % (NUM_VCS - 1), new_packet(74, 100 + 8 * k));
        send(1, 0, new_packet(order == 0 ? 73 : 74, nbytes));
        send(2, 0, new_packet(order == 0 ? 74 : 73, 5 + nbytes % 11));
        send(3, 0, new_packet(73, 25 - nbytes));
      end
    expect_quiet("deleted_handover", 200000);
  end
  port_ctl(9).withhold_pct = 0;
endtask

// ============================================================================
// multicast_group
// ============================================================================
// Overlapping multicasts with deletion on some branches, and group adaptive
// sets, from every port under random backpressure
task automatic test_multicast_group();
  cfg_route(120, (1 << 2) | (1 << 5) | (1 << 8), MODE_MCAST, 1 << 5);
  cfg_route(121, (1 << 2) | (1 << 3), MODE_MCAST, 0);
  cfg_route(122, 'h3FE, MODE_MCAST, 'h0AA);
  cfg_route(130, (1 << 3) | (1 << 4) | (1 << 6), MODE_GAR, 1 << 4);
  cfg_route(131, (1 << 7) | (1 << 9), MODE_GAR, 0);
  cfg_commit();

  for (int p = 1; p < NUM_PORTS; p++) port_ctl(p).withhold_pct = (p % 3) * 20;
  for (int i = 0; i < 400; i++) begin
    int addresses[6] = '{120, 121, 122, 130, 131, 5};
    send(1 + $urandom_range(NUM_PORTS - 2), $urandom_range(NUM_VCS - 1),
         new_packet(addresses[$urandom_range(5)], 1 + $urandom_range(80)));
  end
  expect_quiet("multicast_group", 300000);
  for (int p = 1; p < NUM_PORTS; p++) port_ctl(p).withhold_pct = 0;
endtask

// ============================================================================
// framing_errors
// ============================================================================
// Each faulty packet is followed by a good one on the same VC, which must
// arrive whole after the rest of the faulty packet has been discarded.
task automatic send_faulty(input int vc, input int address, input int kind);
  grm_packet pkt;
  case (kind)
    // unknown control value inside a middle word
    0: begin
      pkt = new_packet(address, 30);
      pkt.set_byte(1, 3, 1'b1, 8'h07);
    end
    // FILL before the end marker, inside a middle word
    1: begin
      pkt = new_packet(address, 30);
      pkt.set_byte(1, 5, 1'b1, CTRL_FILL);
    end
    // data byte after the end marker
    2: begin
      pkt = new_packet(address, 20);
      pkt.set_byte(2, 6, 1'b0, 8'h55);
    end
    // middle word not full of data
    3: begin
      pkt = new_packet(address, 30);
      for (int k = 4; k < BYTES_W; k++) pkt.set_byte(1, k, 1'b1, CTRL_FILL);
    end
    // unknown control value in byte 0 of the first word
    4: begin
      pkt = new_packet(address, 20);
      pkt.set_byte(0, 0, 1'b1, 8'h44);
    end
    // empty packet
    5: begin
      pkt = new_packet(address, 0);
    end
    // unknown control value before the end marker of the last word
    6: begin
      pkt = new_packet(address, 21);
      pkt.set_byte(2, 2, 1'b1, 8'h09);
    end
    // data byte after FILL in the last word
    default: begin
      pkt = new_packet(address, 18);
      pkt.set_byte(2, 5, 1'b0, 8'h66);
    end
  endcase
  send(3, vc, pkt);
  send(3, vc, new_packet(address, 11 + kind));
endtask

task automatic test_framing_errors();
  grm_packet pkt;

  cfg_route(40, 1 << 4, MODE_SINGLE, 0);
  cfg_commit();

  for (int kind = 0; kind < 8; kind++) begin
    send_faulty(kind, 8, kind);
    send_faulty(kind, 40, kind);
  end
  expect_quiet("framing errors");
  if (model_count(COUNT_FRAMING) != 16)
    sb.error($sformatf("model counted %0d framing errors, expected 16", model_count(COUNT_FRAMING)));

  // a good packet ending with EEP is delivered as it is
  pkt = new_packet(8, 27);
  pkt.end_marker = CTRL_EEP;
  pkt.build_words();
  send(3, 1, pkt);
  expect_quiet("packet ending with EEP");

  // Word without credit in mid-packet. The output is held so that the input
  // buffer stops crediting, and the codec then sends one word too many.
  for (int v = 0; v < NUM_VCS; v++) port_ctl(8).starve[v] = 1'b1;
  codec_restart(8, 32);
  pkt = new_packet(8, 1600);
  pkt.overrun = 1'b1;
  send(3, 5, pkt);
  send(3, 5, new_packet(8, 40));
  for (int c = 0; c < 20000 && port_ctl(3).overruns == 0; c++) @(posedge clk);
  if (port_ctl(3).overruns == 0) sb.error("codec never ran out of credit on port 3");
  repeat (100) @(posedge clk);
  for (int v = 0; v < NUM_VCS; v++) port_ctl(8).starve[v] = 1'b0;
  expect_quiet("word without credit");
  if (model_count(COUNT_CREDIT) != 1)
    sb.error($sformatf("model saw %0d credit errors, expected 1", model_count(COUNT_CREDIT)));
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_packet_test(input string name, output bit handled);
  handled = 1'b1;
  case (name)
    "path_unicast":      test_path_unicast();
    "logical_unicast":   test_logical_unicast();
    "several_vns":       test_several_vns();
    "back_to_back":      test_back_to_back();
    "one_credit":        test_one_credit();
    "random_traffic":    test_random_traffic();
    "reset_mid_traffic": test_reset_mid_traffic();
    "link_down":         test_link_down();
    "latency":           test_latency();
    "multicast_group":   test_multicast_group();
    "framing_errors":    test_framing_errors();
    "address_only":      test_address_only();
    "deleted_handover":  test_deleted_handover();
    "equal_words":       test_equal_words();
    default:             handled = 1'b0;
  endcase
endtask
