// ============================================================================
// tb_txp.sv : grm_txp byte streams against a packet-level model
// ============================================================================

module tb_txp;
  import grm_pkg::*;

  localparam int unsigned TEST_PORT = 3;
  localparam int unsigned NUM_PACKETS = 6000;
  localparam int unsigned CLEAN_PACKETS = 2000;
  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned MAX_BYTES = 4 * BYTES_W - 1;
  localparam int unsigned CREDIT_LAG = 3;

  typedef logic [7:0] byte_t;

  logic                       clk;
  // rst_n starts high, so that the first reset is a falling edge that the
  // asynchronous resets of the unit see
  logic                       rst_n = 1'b1;
  tx_slot_t                   slot;
  logic                       port_up;
  logic                       ready_next;
  logic                       link_up;
  logic         [NUM_VCS-1:0] codec_credit;
  link_word_t                 tx_word;
  logic         [NUM_VCS-1:0] credit_return;
  second_spill_t [NUM_VCS-1:0] second_spill;
  second_spill_t              drop_spill;
  second_spill_t              late_spill;
  second_peer_t  [NUM_VCS-1:0] own_peer;
  second_peer_t  [NUM_PORTS-1:0][NUM_VCS-1:0] peer_in;
  port_events_t               events;
  pkt_seq_state_t [NUM_PORTS-1:0] seq_state;

  localparam int unsigned HOLDERS = NUM_PORTS * NUM_VCS;

  grm_txp #(
      .PORT(TEST_PORT)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .xbar_txp_slot_s8      (slot),
      .txp_port_up           (port_up),
      .rxp_txp_ready_next    (ready_next),
      .codec_txp_link_up     (link_up),
      .codec_txp_credit      (codec_credit),
      .ibuf_txp_seq          (seq_state),
      .txp_txp_peer          (peer_in),
      .txp_codec_word        (tx_word),
      .txp_xsch_credit_return(credit_return),
      .txp_ibuf_spill        (second_spill),
      .txp_ibuf_drop         (drop_spill),
      .txp_ibuf_late         (late_spill),
      .txp_peer              (own_peer),
      .txp_stat_events       (events)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Packets
  // ==========================================================================
  // A packet is its bytes, address first, and the end marker after them
  class packet_c;
    byte_t bytes[$];
    byte_t marker;
    logic  del;
    int    fatal_word;
    int    granted;

    function new(int length, logic deleted);
      for (int i = 0; i < length; i++) bytes.push_back(byte_t'($urandom));
      marker     = ($urandom % 8 == 0) ? 8'(CTRL_EEP) : 8'(CTRL_EOP);
      del        = deleted;
      fatal_word = -1;
      granted    = 0;
    endfunction

    function int num_words();
      return bytes.size() / BYTES_W + 1;
    endfunction

    function word_t word(int index);
      word_t w;
      for (int k = 0; k < BYTES_W; k++) begin
        int position = index * BYTES_W + k;
        if (position < bytes.size()) begin
          w.data[8*k+:8] = bytes[position];
          w.flag[k]      = 1'b0;
        end else begin
          w.data[8*k+:8] = (position == bytes.size()) ? marker : 8'(CTRL_FILL);
          w.flag[k]      = 1'b1;
        end
      end
      return w;
    endfunction
  endclass

  // What the codec must receive for one packet
  class expect_c;
    byte_t bytes  [$];
    byte_t marker;
  endclass

  // ==========================================================================
  // Test state
  // ==========================================================================
  int unsigned               seed;
  logic                      trace;
  int unsigned               cycle;
  int unsigned               packets_made;
  int unsigned               packets_done;
  int unsigned               fatal_per_1024;
  int unsigned               close_per_1024;
  int unsigned               idle_per_16;

  packet_c                   waiting        [   NUM_VCS] [          $];
  packet_c                   current        [   NUM_VCS];
  expect_c                   expected       [   NUM_VCS] [          $];
  expect_c                   fatal_exp      [   NUM_VCS];
  byte_t                     received       [   NUM_VCS] [          $];

  int                        matcher_credit [   NUM_VCS];
  logic        [NUM_VCS-1:0] credit_pipe    [CREDIT_LAG];
  int                        codec_capacity [   NUM_VCS];
  int                        codec_held     [   NUM_VCS];
  int                        charged        [   NUM_VCS];
  int                        sent           [   NUM_VCS];
  int                        returned       [   NUM_VCS];

  logic        [NUM_VCS-1:0] second_due;
  packet_c                   second_pkt     [   NUM_VCS];
  second_spill_t             second_src     [   NUM_VCS];
  second_spill_t             spill_due      [          $];

  // Packet numbers at the inputs, counted without wrapping. A held second
  // word is live until its packet is PKT_KEPT tails behind the open one,
  // the oldest kept while exactly that far behind, and gone after that or
  // after a flush of its input.
  int                        open_count     [NUM_PORTS] [NUM_VCS];
  int                        flush_left     [NUM_PORTS];
  int                        advance_per_16;
  int                        held_packet    [   NUM_VCS];
  logic                      held_flushed   [   NUM_VCS];
  logic                      held_counted   [   NUM_VCS];
  pkt_age_e                  held_age       [   NUM_VCS];
  int unsigned               spill_due_cycle[          $];
  int                        spill_due_vc   [          $];
  int                        stale_slots;

  // Held second words of the same packet at other outputs. Every output's
  // registered state is driven at random, with keys copied from the held
  // words here now and then, and this port's own entries are fed back.
  // A held word takes as peers the outputs that hold its key while both are
  // kept, and keeps them, less those that left, once it is gone. A gone
  // word that is discarded is counted a cycle later unless a peer was
  // discarded before or a lower numbered peer in the same cycle.
  logic        [HOLDERS-1:0] held_peers     [   NUM_VCS];
  logic        [HOLDERS-1:0] late_peers     [   NUM_VCS];
  logic                      late_counted   [   NUM_VCS];
  logic                      late_wait      [   NUM_VCS];
  second_spill_t             late_due       [          $];
  int unsigned               late_due_cycle [          $];
  second_spill_t             drop_due       [          $];
  int unsigned               drop_due_cycle [          $];
  logic                      port_up_q;
  logic                      ready_q;
  logic                      link_up_q;
  logic                      down_disable;
  int                        up_run;

  int unsigned               seen_shape     [         2] [MAX_BYTES+1];
  int unsigned               num_fatal;
  int unsigned               num_close;
  int unsigned               num_second;
  int unsigned               num_second_close;
  int unsigned               num_down;
  int unsigned               num_stale;
  int unsigned               num_report     [         3];
  int unsigned               num_quiet;
  int unsigned               num_late;
  int unsigned               num_lost;
  int unsigned               num_peer_late;
  int unsigned               num_tie;
  int unsigned               num_drop;
  int unsigned               num_disable;
  int unsigned               num_cut_lost;

  task automatic fail(string msg);
    $display("tb_txp: cycle %0d: %s", cycle, msg);
    $fatal(1, "TEST FAILED");
  endtask

  // Every length of 1 to 4 words and every end position, deleted or not,
  // then random shapes
  function automatic packet_c make_packet();
    int      length;
    logic    deleted;
    packet_c pkt;
    if (packets_made < 4 * 2 * MAX_BYTES) begin
      length  = 1 + (packets_made % MAX_BYTES);
      deleted = (packets_made / MAX_BYTES) % 2 == 1;
    end else begin
      length  = 1 + ($urandom % MAX_BYTES);
      deleted = $urandom % 2 == 1;
    end
    pkt = new(length, deleted);
    packets_made++;
    return pkt;
  endfunction

  // Output words a grant produces, by the charging rules
  function automatic int charge_of(packet_c pkt, int index);
    logic head;
    logic tail;
    logic past0;
    head  = index == 0;
    tail  = index == pkt.num_words() - 1;
    past0 = pkt.bytes.size() % BYTES_W != 0;
    if (!pkt.del) return 1;
    if (head && !tail) return 0;
    return 1;
  endfunction

  // Expected stream of a finished packet: its bytes, less the address when
  // deleted, cut short by an uncorrectable word or a close. A close discards
  // the bytes that deletion holds back.
  function automatic expect_c expect_of(packet_c pkt, logic closed);
    expect_c exp;
    int      first;
    int      last;
    exp   = new();
    first = pkt.del ? 1 : 0;
    if (pkt.fatal_word >= 0) begin
      last       = pkt.del ? (BYTES_W * (pkt.fatal_word - 1)) : (BYTES_W * pkt.fatal_word - 1);
      exp.marker = 8'(CTRL_EEP);
    end else if (closed) begin
      last       = pkt.del ? (BYTES_W * (pkt.granted - 1)) : (BYTES_W * pkt.granted - 1);
      exp.marker = 8'(CTRL_EEP);
    end else begin
      last       = pkt.bytes.size() - 1;
      exp.marker = pkt.marker;
    end
    for (int i = first; i <= last; i++) exp.bytes.push_back(pkt.bytes[i]);
    return exp;
  endfunction

  // ==========================================================================
  // Input packet numbers
  // ==========================================================================
  function automatic pkt_seq_t seq_of(int count);
    return pkt_seq_t'(((count % PKT_SLOTS) + PKT_SLOTS) % PKT_SLOTS);
  endfunction

  // Open packets advance at a rate that changes every 256 cycles, inputs
  // are flushed now and then, and the oldest marks are random
  task automatic drive_seq();
    if (cycle % 256 == 0) advance_per_16 = $urandom % 12;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (flush_left[p] > 0) begin
        flush_left[p]--;
      end else if (($urandom % 4000) == 0) begin
        flush_left[p] = 1 + $urandom % 4;
      end
      seq_state[p].flush  = flush_left[p] > 0;
      seq_state[p].rd_seq = pkt_seq_t'($urandom);
      for (int v = 0; v < NUM_VCS; v++) begin
        if (flush_left[p] > 0) open_count[p][v] = 0;
        else if (($urandom % 16) < advance_per_16) open_count[p][v]++;
        seq_state[p].open_seq[v] = seq_of(open_count[p][v]);
        for (int k = 0; k < PKT_SLOTS; k++) seq_state[p].counted[v][k] = ($urandom % 256) == 0;
      end
    end
  endtask

  // Peer entries of every output for this cycle
  task automatic drive_peers();
    logic spare;
    for (int q = 0; q < NUM_PORTS; q++) begin
      for (int w = 0; w < NUM_VCS; w++) begin
        second_peer_t entry;
        if (q == TEST_PORT) begin
          entry = own_peer[w];
        end else begin
          entry = peer_in[q][w];
          spare = 1'b0;
          for (int c = 0; c < NUM_VCS; c++)
            spare |= q < TEST_PORT && second_due[c] && held_age[c] == PKT_GONE &&
                     held_peers[c][q*NUM_VCS+w];
          entry.lost = !spare && ($urandom % (q < TEST_PORT ? 8 : 24)) == 0;
          entry.left = entry.lost || (!spare && ($urandom % 48) == 0);
          if (($urandom % (q < TEST_PORT ? 24 : 64)) == 0) begin
            int c = $urandom % NUM_VCS;
            entry.held    = 1'b1;
            entry.in_port = second_src[c].in_port;
            entry.in_vc   = second_src[c].in_vc;
            entry.seq     = seq_of(held_packet[c]);
            entry.kept    = 1'($urandom % 4 != 0);
          end else if (($urandom % 128) == 0) begin
            entry.held = 1'b0;
          end
        end
        peer_in[q][w] = entry;
      end
    end

    // Now and then a lower peer is discarded in the cycle a gone word is
    // decided
    for (int c = 0; c < NUM_VCS; c++) begin
      if (!late_wait[c] || ($urandom % 4) == 0) continue;
      for (int g = 0; g < TEST_PORT * NUM_VCS; g++) begin
        if (late_peers[c][g]) begin
          peer_in[g/NUM_VCS][g%NUM_VCS].lost = 1'b1;
          peer_in[g/NUM_VCS][g%NUM_VCS].left = 1'b1;
          break;
        end
      end
    end
  endtask

  function automatic logic [HOLDERS-1:0] peer_bits(int which);
    logic [HOLDERS-1:0] bits;
    for (int q = 0; q < NUM_PORTS; q++)
      for (int w = 0; w < NUM_VCS; w++)
        bits[q*NUM_VCS+w] = which == 0 ? peer_in[q][w].lost : peer_in[q][w].left;
    return bits;
  endfunction

  // This port's own entries against the model of its held words
  task automatic check_own_peers();
    for (int c = 0; c < NUM_VCS; c++) begin
      logic holds;
      holds = second_due[c] && second_pkt[c].fatal_word < 0;
      if (own_peer[c].held != holds)
        fail($sformatf("VC %0d: peer entry held %b, expected %b", c, own_peer[c].held, holds));
      if (holds && (own_peer[c].kept != (held_age[c] != PKT_GONE) ||
                            own_peer[c].in_port != second_src[c].in_port ||
                            own_peer[c].in_vc != second_src[c].in_vc ||
                            own_peer[c].seq != seq_of(held_packet[c])))
        fail($sformatf("VC %0d: peer entry %p for a held word of <%0d,%0d> number %0d, %s", c,
                       own_peer[c], second_src[c].in_port, second_src[c].in_vc,
                       seq_of(held_packet[c]), held_age[c].name()));
    end
  endtask

  // Gone words discarded in the last cycle are counted now, by the peers
  // they had then and the discards seen now
  task automatic decide_late();
    logic [HOLDERS-1:0] lost;
    lost = peer_bits(0);
    for (int c = 0; c < NUM_VCS; c++) begin
      logic [HOLDERS-1:0] lower;
      if (!late_wait[c]) continue;
      late_wait[c] = 1'b0;
      lower = '0;
      for (int g = 0; g < TEST_PORT * NUM_VCS + c; g++) lower[g] = 1'b1;
      if (late_counted[c]) begin
        num_quiet++;
      end else if ((late_peers[c] & lost & lower) != '0) begin
        num_tie++;
      end else begin
        second_spill_t report;
        report         = '0;
        report.valid   = 1'b1;
        report.in_port = second_src[c].in_port;
        report.in_vc   = second_src[c].in_vc;
        report.age     = PKT_GONE;
        late_due.push_back(report);
        late_due_cycle.push_back(cycle + 2 + NUM_VCS);
        num_report[PKT_GONE]++;
      end
    end
  endtask

  // Age of each held second word in this cycle, its count so far and its
  // peers. The input's mark is read while the packet is kept.
  task automatic age_held();
    logic [HOLDERS-1:0] lost;
    logic [HOLDERS-1:0] left;
    lost = peer_bits(0);
    left = peer_bits(1);
    for (int c = 0; c < NUM_VCS; c++) begin
      int       p, v, behind;
      pkt_age_e last_age;
      logic     mark_ok;
      if (!second_due[c]) continue;
      p = second_src[c].in_port;
      v = second_src[c].in_vc;
      last_age = held_age[c];
      behind = open_count[p][v] - held_packet[c];

      mark_ok = last_age == PKT_LIVE || (last_age != PKT_GONE && behind == int'(PKT_KEPT));
      if (mark_ok && seq_state[p].counted[v][seq_of(held_packet[c])]) held_counted[c] = 1'b1;
      if ((held_peers[c] & lost) != '0) begin
        if (!held_counted[c] && last_age == PKT_GONE) num_late++;
        held_counted[c] = 1'b1;
      end

      if (last_age != PKT_GONE) begin
        for (int q = 0; q < NUM_PORTS; q++)
          for (int w = 0; w < NUM_VCS; w++)
            held_peers[c][q*NUM_VCS+w] = !(q == TEST_PORT && w == c) && peer_in[q][w].held &&
                peer_in[q][w].kept && peer_in[q][w].in_port == second_src[c].in_port &&
                peer_in[q][w].in_vc == second_src[c].in_vc &&
                peer_in[q][w].seq == seq_of(held_packet[c]);
        if (held_peers[c] != '0) num_peer_late++;
      end else begin
        held_peers[c] &= ~left;
      end

      if (seq_state[p].flush) held_flushed[c] = 1'b1;
      if (held_flushed[c] || (last_age == PKT_OLDEST && behind != int'(PKT_KEPT)) ||
          last_age == PKT_GONE) begin
        held_age[c] = PKT_GONE;
      end else if (behind == int'(PKT_KEPT)) begin
        held_age[c] = PKT_OLDEST;
      end else begin
        held_age[c] = PKT_LIVE;
      end
    end
  endtask

  // A discarded second word is reported at once while its packet is kept,
  // and decided a cycle later once it is gone
  task automatic discard_second(int c);
    if (held_age[c] == PKT_GONE) begin
      late_wait[c]    = 1'b1;
      late_peers[c]   = held_peers[c];
      late_counted[c] = held_counted[c];
    end else if (held_age[c] == PKT_LIVE || !held_counted[c]) begin
      second_spill_t report;
      report     = second_src[c];
      report.seq = seq_of(held_packet[c]);
      report.age = held_age[c];
      spill_due.push_back(report);
      spill_due_cycle.push_back(cycle + 1);
      spill_due_vc.push_back(c);
      num_report[held_age[c]]++;
    end else begin
      num_quiet++;
    end
  endtask

  // ==========================================================================
  // Matcher model
  // ==========================================================================
  task automatic grant_slot();
    int          choices    [$];
    int          v;
    int          index;
    int          cost;
    logic        close;
    int unsigned close_odds;
    packet_c     pkt;
    out_grant_t  grant;

    slot  = '0;
    grant = '0;

    if (stale_slots > 0) begin
      // Slots granted before the port went down. In the cycle link_up falls
      // the port is still up, so a second slot goes only to a VC that owes
      // its second word, and a word only to one that does not.
      grant.valid      = 1'b1;
      grant.kind       = slot_kind_e'($urandom % 3);
      grant.out_vc     = VC_W'($urandom);
      if (port_up && grant.kind == SLOT_SECOND && !second_due[grant.out_vc])
        grant.kind = SLOT_WORD;
      if (port_up && grant.kind == SLOT_WORD && second_due[grant.out_vc])
        grant.kind = SLOT_SECOND;
      grant.head       = 1'($urandom);
      grant.tail       = 1'($urandom);
      grant.tail_past0 = 1'($urandom);
      grant.del        = 1'($urandom);
      slot.grant       = grant;
      slot.word        = word_t'({$urandom, $urandom, $urandom});
      slot.ecc_fatal   = ($urandom % 4) == 0;
      if (grant.kind == SLOT_WORD && !(port_up && ready_next && link_up && up_run > CREDIT_LAG))
          begin
        second_spill_t report;
        grant.in_port    = PORT_W'($urandom % NUM_PORTS);
        grant.in_vc      = VC_W'($urandom);
        slot.grant       = grant;
        report           = '0;
        report.valid     = 1'b1;
        report.in_port   = grant.in_port;
        report.in_vc     = grant.in_vc;
        report.seq       = seq_state[grant.in_port].rd_seq;
        report.age       = PKT_LIVE;
        drop_due.push_back(report);
        drop_due_cycle.push_back(cycle + 1);
        num_drop++;
      end
      stale_slots--;
      num_stale++;
      return;
    end

    // A slot is granted three cycles ahead, with the port up all along
    if (up_run <= CREDIT_LAG || ($urandom % 16) < idle_per_16) return;

    // The second word of a deleted tail takes a credit and a slot of its
    // own, and no word of its VC goes before it
    for (int c = 0; c < NUM_VCS; c++) begin
      if (second_due[c]) begin
        if (matcher_credit[c] >= 1) choices.push_back(c);
      end else if (current[c] == null && waiting[c].size() > 0) begin
        if (matcher_credit[c] >= charge_of(waiting[c][0], 0)) choices.push_back(c);
      end else if (current[c] != null) begin
        if (matcher_credit[c] >= charge_of(
                current[c], current[c].granted
            ) || (close_per_1024 > 0 && matcher_credit[c] >= 1)) begin
          choices.push_back(c);
        end
      end
    end
    if (choices.size() == 0) return;

    v = choices[$urandom%choices.size()];

    // A close in place of the second word discards its bytes, and the
    // packet's input VC is reported as spilled
    if (second_due[v] && second_pkt[v].fatal_word < 0 && ($urandom % 1024) < 8 * close_per_1024)
        begin
      matcher_credit[v]--;
      charged[v]++;
      grant.valid   = 1'b1;
      grant.kind    = SLOT_EEP;
      grant.out_vc  = VC_W'(v);
      slot.grant    = grant;
      second_due[v] = 1'b0;
      expected[v][$] = expect_of(second_pkt[v], 1'b1);
      discard_second(v);
      num_second_close++;
      return;
    end
    if (second_due[v]) begin
      matcher_credit[v]--;
      charged[v]++;
      grant.valid   = 1'b1;
      grant.kind    = SLOT_SECOND;
      grant.out_vc  = VC_W'(v);
      slot.grant    = grant;
      second_due[v] = 1'b0;
      num_second++;
      return;
    end
    if (current[v] == null) current[v] = waiting[v].pop_front();
    pkt = current[v];
    index = pkt.granted;
    // Closes are likelier after an uncorrectable word, to reach the dropping state
    close_odds = (pkt.fatal_word >= 0) ? 256 : close_per_1024;
    close = (index > 0) && (($urandom % 1024) < close_odds) && (matcher_credit[v] >= 1);
    cost = close ? 1 : charge_of(pkt, index);
    if (matcher_credit[v] < cost) return;

    matcher_credit[v] -= cost;
    charged[v] += cost;
    grant.valid   = 1'b1;
    grant.in_port = PORT_W'($urandom % NUM_PORTS);
    grant.in_vc   = VC_W'($urandom);
    grant.out_vc  = VC_W'(v);

    if (close) begin
      grant.kind = SLOT_EEP;
      slot.grant = grant;
      if (pkt.fatal_word < 0) expected[v].push_back(expect_of(pkt, 1'b1));
      current[v] = null;
      packets_done++;
      num_close++;
      return;
    end

    grant.kind       = SLOT_WORD;
    grant.head       = index == 0;
    grant.tail       = index == pkt.num_words() - 1;
    grant.tail_past0 = grant.tail && (pkt.bytes.size() % BYTES_W != 0);
    grant.del        = pkt.del;
    slot.grant       = grant;
    slot.word        = pkt.word(index);
    if (($urandom % 1024) < fatal_per_1024) begin
      slot.ecc_fatal = 1'b1;
      slot.word      = word_t'({$urandom, $urandom, $urandom});
      if (pkt.fatal_word < 0) begin
        pkt.fatal_word = index;
        fatal_exp[v] = expect_of(pkt, 1'b0);
        expected[v].push_back(fatal_exp[v]);
      end
      num_fatal++;
    end
    pkt.granted++;

    // The tail's packet is at most one behind and two ahead of the open one
    if (pkt.del && !grant.head && grant.tail && grant.tail_past0) begin
      int p = grant.in_port;
      second_due[v]         = 1'b1;
      second_pkt[v]         = pkt;
      second_src[v]         = '0;
      second_src[v].valid   = 1'b1;
      second_src[v].in_port = grant.in_port;
      second_src[v].in_vc   = grant.in_vc;
      held_packet[v]        = open_count[p][grant.in_vc] - 1 + $urandom % 4;
      held_flushed[v]       = 1'b0;
      held_counted[v]       = 1'b0;
      held_peers[v]         = '0;
      held_age[v]           = PKT_LIVE;
      seq_state[p].rd_seq   = seq_of(held_packet[v]);
    end
    if (grant.tail) begin
      int size = pkt.bytes.size();
      seen_shape[pkt.del][size]++;
      if (pkt.fatal_word < 0) expected[v].push_back(expect_of(pkt, 1'b0));
      current[v] = null;
      packets_done++;
    end
  endtask

  // ==========================================================================
  // Codec model
  // ==========================================================================
  task automatic drive_credits();
    for (int v = 0; v < NUM_VCS; v++) begin
      int unsigned dice = $urandom % 4;
      codec_credit[v] = port_up && ready_next && link_up && (codec_held[v] < codec_capacity[v]) &&
          (dice != 0);
      if (codec_credit[v]) codec_held[v]++;
    end
  endtask

  task automatic take_credits();
    for (int v = 0; v < NUM_VCS; v++) begin
      if (credit_pipe[CREDIT_LAG-1][v]) matcher_credit[v]++;
      if (credit_return[v]) begin
        matcher_credit[v]++;
        returned[v]++;
      end
    end
    for (int i = CREDIT_LAG - 1; i > 0; i--) credit_pipe[i] = credit_pipe[i-1];
    credit_pipe[0] = codec_credit;
  endtask

  // ==========================================================================
  // Monitor
  // ==========================================================================
  task automatic check_word();
    logic    [VC_W-1:0] v;
    byte_t              value;
    logic               has_end;
    logic               has_eep;
    logic               ended;
    expect_c            exp;

    has_end = 1'b0;
    has_eep = 1'b0;
    if (!tx_word.valid) begin
      if (events != '0) fail("statistics event without a word");
      return;
    end
    if (!port_up_q) fail("word sent while the port was down");
    if (!ready_q) fail("word on the pins while port_ready is low");
    if (!link_up_q) fail("word sent in the cycle after link_up fell");

    v = tx_word.vc;
    sent[v]++;
    if (codec_held[v] == 0) fail($sformatf("codec overrun on VC %0d", v));
    codec_held[v]--;

    ended = 1'b0;
    for (int k = 0; k < BYTES_W; k++) begin
      value = tx_word.word.data[8*k+:8];
      if (ended) begin
        if (!tx_word.word.flag[k] || value != 8'(CTRL_FILL)) begin
          fail($sformatf("VC %0d: byte %0d after the end marker is not FILL", v, k));
        end
      end else if (!tx_word.word.flag[k]) begin
        received[v].push_back(value);
      end else begin
        if (value != 8'(CTRL_EOP) && value != 8'(CTRL_EEP)) begin
          fail($sformatf("VC %0d: control byte %h before the end marker", v, value));
        end
        if (expected[v].size() == 0) fail($sformatf("VC %0d: packet end not expected", v));
        exp = expected[v].pop_front();
        if (value != exp.marker)
          fail($sformatf("VC %0d: end marker %h, want %h", v, value, exp.marker));
        if (received[v] != exp.bytes) begin
          fail($sformatf(
               "VC %0d: packet of %0d bytes %p, want %0d bytes %p",
               v,
               received[v].size(),
               received[v],
               exp.bytes.size(),
               exp.bytes
               ));
        end
        received[v].delete();
        ended   = 1'b1;
        has_end = 1'b1;
        has_eep = value == 8'(CTRL_EEP);
      end
    end

    if (events.tx_packet != has_end || events.tx_eep != has_eep ||
        (has_end && events.tx_vc != v)) begin
      fail($sformatf("statistics %p for a word on VC %0d", events, v));
    end
    if (events.rx_packet || events.rx_eep || events.spill || events.err_framing ||
        events.err_credit || events.err_ecc_single || events.err_ecc_double || events.err_route ||
        events.err_inband || events.err_integrity) begin
      fail("receive or error event from the egress");
    end
  endtask

  // A discarded second word is reported with the input of its packet
  task automatic check_second_spill();
    for (int v = 0; v < NUM_VCS; v++) begin
      int hit;
      if (!second_spill[v].valid) continue;
      hit = -1;
      foreach (spill_due[i]) if (hit < 0 && spill_due_vc[i] == v && spill_due_cycle[i] == cycle) hit = i;
      if (hit < 0) fail($sformatf("spill reported on VC %0d without a discarded second word", v));
      if (second_spill[v] != spill_due[hit])
        fail($sformatf("spill reported on VC %0d for %p, expected %p", v, second_spill[v],
                       spill_due[hit]));
      spill_due.delete(hit);
      spill_due_cycle.delete(hit);
      spill_due_vc.delete(hit);
    end
    if (spill_due.size() > 0 && spill_due_cycle[0] <= cycle)
      fail($sformatf("spill of %p on VC %0d not reported", spill_due[0], spill_due_vc[0]));
  endtask

  // Counts of gone packets leave in any order within a few cycles, and a
  // word dropped with its port is reported in the next cycle
  task automatic check_late_drop();
    if (late_spill.valid) begin
      int hit;
      hit = -1;
      foreach (late_due[i])
        if (hit < 0 && late_due[i].in_port == late_spill.in_port &&
            late_due[i].in_vc == late_spill.in_vc) hit = i;
      if (hit < 0 || late_spill != late_due[hit])
        fail($sformatf("count of a gone packet %p not expected", late_spill));
      late_due.delete(hit);
      late_due_cycle.delete(hit);
    end
    foreach (late_due_cycle[i])
      if (late_due_cycle[i] < cycle) fail($sformatf("count of gone packet %p not sent", late_due[i]));

    if (drop_spill.valid) begin
      if (drop_due.size() == 0 || drop_due_cycle[0] != cycle || drop_spill != drop_due[0])
        fail($sformatf("dropped word reported as %p, expected %p", drop_spill,
                       drop_due.size() ? drop_due[0] : second_spill_t'('0)));
      void'(drop_due.pop_front());
      void'(drop_due_cycle.pop_front());
    end
    if (drop_due.size() > 0 && drop_due_cycle[0] <= cycle)
      fail($sformatf("dropped word %p not reported", drop_due[0]));
  endtask

  // The port going down drops every held second word at once, and each is
  // reported as a close would report it
  task automatic lose_seconds();
    if (port_up || !port_up_q) return;
    for (int c = 0; c < NUM_VCS; c++) begin
      if (!second_due[c]) continue;
      second_due[c] = 1'b0;
      if (second_pkt[c].fatal_word >= 0) continue;
      void'(expected[c].pop_back());
      discard_second(c);
      num_lost++;
    end
  endtask

  // Every charged output word is sent or returned
  task automatic check_accounts();
    if (second_due != '0) return;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (charged[v] != sent[v] + returned[v]) begin
        fail(
            $sformatf(
            "VC %0d: %0d words charged, %0d sent, %0d returned", v, charged[v], sent[v], returned[v]
            ));
      end
    end
  endtask

  // ==========================================================================
  // Port down
  // ==========================================================================
  task automatic take_port_down();
    check_accounts();
    for (int v = 0; v < NUM_VCS; v++) begin
      // A packet cut by an uncorrectable word may still owe its EEP, which
      // the port going down drops with the branch
      if (current[v] != null && current[v].fatal_word >= 0)
        foreach (expected[v][i]) if (expected[v][i] == fatal_exp[v]) expected[v].delete(i);
      if (current[v] != null) packets_done++;
      current[v]        = null;
      matcher_credit[v] = 0;
      codec_held[v]     = 0;
      charged[v]        = 0;
      sent[v]           = 0;
      returned[v]       = 0;
      received[v].delete();
    end
    for (int i = 0; i < CREDIT_LAG; i++) credit_pipe[i] = '0;
    stale_slots = CREDIT_LAG;
    num_down++;
  endtask

  // ==========================================================================
  // Disable at each word of a packet
  // ==========================================================================
  // One cycle of the directed cases, with the monitors of the random run
  task automatic directed_cycle();
    port_up_q = port_up;
    ready_q   = ready_next;
    link_up_q = link_up;
    @(negedge clk);
    cycle++;
    check_word();
    check_second_spill();
    check_late_drop();
    slot         = '0;
    codec_credit = '0;
  endtask

  // Report of a word lost from the packet being sent
  function automatic second_spill_t live_report(int in_port, int in_vc, pkt_seq_t seq);
    second_spill_t report;
    report         = '0;
    report.valid   = 1'b1;
    report.in_port = PORT_W'(in_port);
    report.in_vc   = VC_W'(in_vc);
    report.seq     = seq;
    report.age     = PKT_LIVE;
    return report;
  endfunction

  // A packet of the given words on one VC, with port_ready falling in the
  // cycle of its slot 'cut' and port_up in the next. The slots from 'cut'
  // on, up to two more grants in flight, are lost. The words before 'cut'
  // must reach the codec and each lost word must be reported once. With
  // 'cut' equal to the number of words, the lost slot is the second word
  // of the deleted tail, which goes down with the port.
  task automatic disable_case(int words, logic deleted, int cut);
    packet_c       pkt;
    expect_c       exp;
    int            v;
    int            length;
    int            slots;
    int unsigned   in_port;
    int unsigned   in_vc;
    pkt_seq_t      seq;
    out_grant_t    grant;
    second_spill_t report;

    length = BYTES_W * (words - 1);
    if (words == 1 || cut == words || ($urandom % 2) == 0) length += 1 + $urandom % (BYTES_W - 1);
    pkt     = new(length, deleted);
    v       = $urandom % NUM_VCS;
    in_port = $urandom % NUM_PORTS;
    in_vc   = $urandom % NUM_VCS;
    seq     = pkt_seq_t'($urandom);
    slots   = (cut == words) ? words + 1 : words;

    seq_state                          = '0;
    seq_state[in_port].rd_seq          = seq;
    seq_state[in_port].open_seq[in_vc] = seq;

    for (int i = 0; i <= words; i++) begin
      codec_credit[v] = 1'b1;
      codec_held[v]++;
      directed_cycle();
    end

    for (int t = 0; t <= cut + 3; t++) begin
      if (t == cut) ready_next = 1'b0;
      if (t == cut + 1) begin
        port_up = 1'b0;
        if (cut == words) begin
          report = live_report(in_port, in_vc, seq);
          spill_due.push_back(report);
          spill_due_cycle.push_back(cycle + 1);
          spill_due_vc.push_back(v);
        end
      end

      if (t < slots && t <= cut + 2) begin
        grant         = '0;
        grant.valid   = 1'b1;
        grant.out_vc  = VC_W'(v);
        grant.in_port = PORT_W'(in_port);
        grant.in_vc   = VC_W'(in_vc);
        if (t < words) begin
          grant.kind       = SLOT_WORD;
          grant.head       = t == 0;
          grant.tail       = t == words - 1;
          grant.tail_past0 = grant.tail && (length % BYTES_W != 0);
          grant.del        = deleted;
          slot.word        = pkt.word(t);
        end else begin
          grant.kind = SLOT_SECOND;
        end
        slot.grant = grant;

        if (t >= cut && grant.kind == SLOT_WORD) begin
          report = live_report(in_port, in_vc, seq);
          drop_due.push_back(report);
          drop_due_cycle.push_back(cycle + 1);
          num_cut_lost++;
        end
      end
      directed_cycle();
    end

    // The codec holds the part sent before the cut
    pkt.granted = (cut == words) ? words : cut;
    exp = expect_of(pkt, 1'b1);
    if (received[v] != exp.bytes)
      fail($sformatf("disable at slot %0d of %0d, deleted %0d: VC %0d received %p, want %p", cut,
                     words, deleted, v, received[v], exp.bytes));
    if (drop_due.size() != 0 || spill_due.size() != 0)
      fail($sformatf("disable at slot %0d of %0d, deleted %0d: loss not reported", cut, words,
                     deleted));
    received[v].delete();
    foreach (codec_held[w]) codec_held[w] = 0;

    ready_next = 1'b1;
    directed_cycle();
    port_up = 1'b1;
    repeat (CREDIT_LAG + 2) directed_cycle();
    num_disable++;
  endtask

  // Every phase of a packet, whole and deleted, with the port first taken
  // down once to clear what the random run left
  task automatic disable_phases();
    peer_in    = '0;
    seq_state  = '0;
    ready_next = 1'b0;
    directed_cycle();
    port_up = 1'b0;
    directed_cycle();
    ready_next = 1'b1;
    directed_cycle();
    port_up = 1'b1;
    repeat (CREDIT_LAG + 2) directed_cycle();

    for (int round = 0; round < 4; round++) begin
      for (int deleted = 0; deleted < 2; deleted++) begin
        disable_case(1, 1'(deleted), 0);
        for (int cut = 0; cut < 3; cut++) disable_case(3, 1'(deleted), cut);
      end
      disable_case(2, 1'b1, 2);
    end
  endtask

  // ==========================================================================
  // Main loop
  // ==========================================================================
  initial begin
    int down_cycles;
    int drain;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    trace          = $test$plusargs("trace");

    packets_made   = 0;
    packets_done   = 0;
    fatal_per_1024 = 0;
    close_per_1024 = 0;
    idle_per_16    = 2;
    second_due     = '0;
    stale_slots    = 0;
    down_cycles    = 0;
    drain          = 0;
    num_fatal      = 0;
    num_close      = 0;
    num_second     = 0;
    num_second_close = 0;
    num_down       = 0;
    num_stale      = 0;
    num_quiet      = 0;
    num_late       = 0;
    num_lost       = 0;
    num_peer_late  = 0;
    num_tie        = 0;
    num_drop       = 0;
    peer_in        = '0;
    foreach (late_wait[c]) late_wait[c] = 1'b0;
    foreach (held_peers[c]) held_peers[c] = '0;
    advance_per_16 = 2;
    foreach (num_report[k]) num_report[k] = 0;
    foreach (open_count[p, v]) open_count[p][v] = 0;
    foreach (flush_left[p]) flush_left[p] = 0;
    seq_state      = '0;
    port_up_q      = 1'b0;
    ready_q        = 1'b0;
    link_up_q      = 1'b0;
    down_disable   = 1'b0;
    num_disable    = 0;
    num_cut_lost   = 0;
    up_run         = 0;
    for (int v = 0; v < NUM_VCS; v++) begin
      current[v]        = null;
      matcher_credit[v] = 0;
      codec_held[v]     = 0;
      codec_capacity[v] = 2 + ($urandom % 5);
      charged[v]        = 0;
      sent[v]           = 0;
      returned[v]       = 0;
    end
    foreach (seen_shape[d, n]) seen_shape[d][n] = 0;
    for (int i = 0; i < CREDIT_LAG; i++) credit_pipe[i] = '0;

    slot         = '0;
    port_up      = 1'b0;
    ready_next   = 1'b0;
    link_up      = 1'b0;
    codec_credit = '0;
    rst_n        = 1'b0;
    repeat (3) @(negedge clk);
    if (tx_word.valid) fail("transmit valid in reset");
    rst_n = 1'b1;
    @(negedge clk);
    link_up    = 1'b1;
    ready_next = 1'b1;
    ready_q    = 1'b1;
    @(negedge clk);
    port_up = 1'b1;

    for (cycle = 0;; cycle++) begin
      @(negedge clk);
      check_word();
      check_second_spill();
      check_late_drop();
      check_own_peers();
      take_credits();
      check_accounts();

      // Errors, closes and port-down pulses after the clean sweep
      if (packets_done >= CLEAN_PACKETS) begin
        fatal_per_1024 = 12;
        close_per_1024 = 16;
      end
      if (cycle % 16 == 0) idle_per_16 = $urandom % 8;

      // The link, or port_ready at a disable, falls a cycle before port_up
      // and rises a cycle before it, as rxp reports the port
      if (down_cycles > 0) begin
        down_cycles--;
        port_up = down_cycles > 0 ? 1'b0 : 1'b1;
        if (down_disable) ready_next = down_cycles <= 1;
        else link_up = down_cycles <= 1;
      end else if (packets_done >= CLEAN_PACKETS && packets_made < NUM_PACKETS &&
                   stale_slots == 0 && ($urandom % 1500) == 0) begin
        take_port_down();
        down_cycles  = 2 + $urandom % 5;
        down_disable = 1'($urandom);
        if (down_disable) ready_next = 1'b0;
        else link_up = 1'b0;
        if (down_disable) num_disable++;
      end

      up_run = port_up ? up_run + 1 : 0;

      for (int v = 0; v < NUM_VCS; v++) begin
        while (packets_made < NUM_PACKETS && waiting[v].size() < 2)
        waiting[v].push_back(make_packet());
      end

      drive_seq();
      drive_peers();
      decide_late();
      age_held();
      lose_seconds();
      grant_slot();
      drive_credits();
      port_up_q = port_up;
      ready_q   = ready_next;
      link_up_q = link_up;
      if (trace) begin
        $display("%0d up %b slot %b kind %0d vc %0d h%b t%b p%b d%b fatal %b word %h", cycle,
                 port_up, slot.grant.valid, slot.grant.kind, slot.grant.out_vc, slot.grant.head,
                 slot.grant.tail, slot.grant.tail_past0, slot.grant.del, slot.ecc_fatal, slot.word);
        $display("%0d out %b vc %0d %h return %b", cycle, tx_word.valid, tx_word.vc, tx_word.word,
                 credit_return);
      end

      if (packets_made >= NUM_PACKETS && packets_done >= packets_made) begin
        drain++;
        if (drain > 8) break;
      end
      if (cycle > WATCHDOG) fail("watchdog expired");
    end

    check_accounts();
    for (int v = 0; v < NUM_VCS; v++) begin
      if (expected[v].size() != 0)
        fail($sformatf("VC %0d: %0d packets never ended", v, expected[v].size()));
      if (received[v].size() != 0) fail($sformatf("VC %0d: bytes left after the last packet", v));
    end
    for (int d = 0; d < 2; d++) begin
      for (int n = 1; n <= MAX_BYTES; n++) begin
        if (seen_shape[d][n] == 0)
          fail($sformatf("packet of %0d bytes, deleted %0d, never sent", n, d));
      end
    end
    if (num_fatal == 0 || num_close == 0 || num_second == 0 || num_second_close == 0 ||
        num_down == 0 || num_stale == 0 || num_disable == 0) begin
      fail("an error, close, second slot, port-down or disable case was never exercised");
    end
    $display("tb_txp: %0d packets, %0d uncorrectable words, %0d closes, %0d second slots",
             packets_done, num_fatal, num_close, num_second);
    $display("tb_txp: %0d second words discarded by a close", num_second_close);
    $display("tb_txp: reported live %0d, oldest %0d, gone %0d, already counted %0d",
             num_report[PKT_LIVE], num_report[PKT_OLDEST], num_report[PKT_GONE], num_quiet);
    $display("tb_txp: %0d gone second words taken as counted by a peer, %0d lost with the port",
             num_late, num_lost);
    $display("tb_txp: %0d cycles with kept peers, %0d gone discards left to a lower peer, %0d words dropped",
             num_peer_late, num_tie, num_drop);
    $display("tb_txp: %0d port-down pulses, %0d stale slots, %0d cycles", num_down, num_stale,
             cycle);
    if (late_due.size() != 0 || drop_due.size() != 0) fail("counts or dropped words never reported");
    disable_phases();
    $display("tb_txp: %0d disables in all, %0d words lost at a disable in the directed cases",
             num_disable, num_cut_lost);
    if (num_report[PKT_LIVE] == 0 || num_report[PKT_OLDEST] == 0 || num_report[PKT_GONE] == 0 ||
        num_quiet == 0 || num_late == 0 || num_lost == 0 || num_tie == 0 || num_drop == 0) begin
      fail("a discarded second word of some packet age was never reported or left out");
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG + 1000) @(posedge clk);
    $fatal(1, "tb_txp: watchdog expired");
  end

endmodule
