// ============================================================================
// tb_ibuf.sv : unit testbench of the shared input buffer
// ============================================================================

module tb_ibuf;
  import grm_pkg::*;

  localparam int QUOTA = 16;
  localparam int POOL = 376;
  localparam int MAX_SHARE = 112;
  localparam int WATCHDOG = 400_000;
  localparam int STARVE_LIMIT = 40;
  localparam int CREDIT_LIMIT = 24;
  localparam int RELOOKUP_LATENCY = 2;

  typedef struct {
    word_t      word;
    logic       head;
    logic [7:0] addr_byte;
    logic       tail;
    logic       tail_past0;
    logic       close;
    int         addr;
    int         flips;
    int         pkt;
  } entry_t;

  typedef struct {
    int    vc;
    word_t word;
    int    flips;
    int    due;
    int    pkt;
  } read_t;

  typedef struct {
    int vc;
    int addr;
    bit last;
    bit read;
    bit cancel;
    int commit_at;
  } grant_t;

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================
  logic clk = 1'b0;
  // rst_n starts high, so that the first reset is a falling edge that the
  // asynchronous resets of the unit see
  logic rst_n = 1'b1;
  int   cycle = 0;
  int   seed = 1;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  function automatic void fail(input string message);
    $fatal(1, "cycle %0d: %s", cycle, message);
  endfunction

  // ==========================================================================
  // Device under test
  // ==========================================================================
  rx_write_t                                      rx_write;
  logic                                           port_up;
  logic         [  SHARE_W-1:0]                   share_limit;
  logic         [  NUM_VCS-1:0]                   credit;
  logic                                           flush;
  logic                                           conn_flush;
  logic                                           tmo_flush;
  logic         [  NUM_VCS-1:0]                   req_valid;
  logic         [  NUM_VCS-1:0][             7:0] req_addr_byte;
  logic         [  NUM_VCS-1:0]                   ack;
  logic         [  NUM_VCS-1:0]                   relookup;
  logic         [  NUM_VCS-1:0]                   spill;
  logic         [  NUM_VCS-1:0]                   spilling_out;
  second_hits_t                                   second_rep;
  pkt_seq_state_t                                 seq_state;
  logic         [  NUM_VCS-1:0]                   cut;
  logic         [  NUM_VCS-1:0]                   connected;
  win_entry_t   [  NUM_VCS-1:0][   WIN_DEPTH-1:0] win;
  logic         [  NUM_VCS-1:0]                   more;
  logic         [NUM_BANKS-1:0]                   veto;
  rd_launch_t                                     launch;
  rd_commit_t                                     commit;
  rd_data_t                                       rd_data;
  logic                                           integrity_err;
  port_events_t                                   events;

  // The synthesized netlist has no parameters
`ifdef GRM_GATES
  grm_ibuf_gates dut (
`else
  grm_ibuf #(
      .PORT(1)
  ) dut (
`endif
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rxp_ibuf_write        (rx_write),
      .rxp_ibuf_port_up      (port_up),
      .cfg_ibuf_share_limit  (share_limit),
      .ibuf_rxp_credit       (credit),
      .ibuf_rxp_flush        (flush),
      .ibuf_conn_flush       (conn_flush),
      .ibuf_tmo_flush        (tmo_flush),
      .ibuf_hdr_req_valid    (req_valid),
      .ibuf_hdr_req_addr_byte(req_addr_byte),
      .hdr_ibuf_ack          (ack),
      .conn_ibuf_relookup    (relookup),
      .conn_ibuf_waiting     ('0),
      .conn_ibuf_spill       (spill),
      .ibuf_conn_spilling    (spilling_out),
      .conn_ibuf_cut         (cut),
      .conn_ibuf_connected   (connected),
      .ibuf_xsch_win         (win),
      .ibuf_xsch_more        (more),
      .ibuf_xsch_bank_veto   (veto),
      .xsch_ibuf_rd_s6       (launch),
      .xsch_ibuf_commit_s7   (commit),
      .ibuf_xbar_rd_s7       (rd_data),
      .txp_ibuf_second_spill (second_rep),
      .ibuf_txp_seq          (seq_state),
      .ibuf_cfg_integrity_err(integrity_err),
      .ibuf_stat_events      (events)
  );

  // The source model encodes the word as rxp does
  word_t     send_word_q;
  ecc_word_t send_ecc;

  grm_secded_enc u_enc (
      .word    (send_word_q),
      .ecc_word(send_ecc)
  );

  logic            send_valid_q;
  logic            send_close_q;
  logic [VC_W-1:0] send_vc_q;
  logic            send_head_q;
  logic [     7:0] send_addr_byte_q;
  logic            send_tail_q;
  logic            send_tail_past0_q;

  always_comb begin
    rx_write.valid      = send_valid_q;
    rx_write.close      = send_close_q;
    rx_write.vc         = send_vc_q;
    rx_write.ecc_word   = send_ecc;
    rx_write.head       = send_head_q;
    rx_write.addr_byte  = send_addr_byte_q;
    rx_write.tail       = send_tail_q;
    rx_write.tail_past0 = send_tail_past0_q;
  end

  // ==========================================================================
  // Knobs set by the test phases
  // ==========================================================================
  bit src_on     [NUM_VCS];
  bit src_pause  [NUM_VCS];
  int src_limit  [NUM_VCS];
  int src_rate = 100;
  int max_len = 8;
  int fixed_len = 0;
  bit sink_stall [NUM_VCS];
  int match_rate = 100;
  int mcast_rate = 0;
  int slow_commit_rate = 30;
  int cancel_per_1000 = 0;
  int closed_per_1000 = 0;
  int ack_delay = 2;
  int relookup_rate = 0;
  int spill_rate = 0;
  int second_per_1000 = 0;
  int cut_per_1000 = 0;
  bit link_up = 1'b1;
  bit allow_flush = 1'b0;
  bit src_rr = 1'b0;
  bit spill_now  [NUM_VCS];
  bit hold_conn  [NUM_VCS];
  int hold_per_1000 = 0;
  int watch_vc = -1;

  // ==========================================================================
  // Model state
  // ==========================================================================
  entry_t                 model          [NUM_VCS] [$];
  entry_t                 pending        [NUM_VCS] [$];
  logic   [        7:0]   pkt_byte       [NUM_VCS] [int];
  read_t                  reads          [      $];
  grant_t                 flight         [      $];
  int                     credits        [NUM_VCS];
  int                     words          [NUM_VCS];
  int                     sent           [NUM_VCS];
  int                     lookup_next    [NUM_VCS];
  int                     oldest_live    [NUM_VCS];
  int                     started_pkt    [NUM_VCS];
  int                     reads_left     [NUM_VCS];
  bit                     open_packet    [NUM_VCS];
  bit                     spilling       [NUM_VCS];
  int                     spill_age      [NUM_VCS];
  int                     send_pkt       [NUM_VCS];
  int                     last_tail_pkt  [NUM_VCS];
  bit                     just_sent      [NUM_VCS];
  bit                     pkt_marked     [NUM_VCS] [int];
  int                     second_reports = 0;
  int                     cut_reports = 0;
  int                     cut_counts = 0;
  int                     cut_at_tail = 0;
  int                     tail_cut_per_100 = 0;
  int                     flush_quiet = 0;
  int                     second_counts = 0;
  int                     second_kinds   [3];
  int                     second_due_pkt [NUM_VCS];
  int                     tails_left     [NUM_VCS];
  int                     tail_pkt_at    [NUM_VCS] [int];
  int                     spill_expected [NUM_VCS];
  int                     spill_counted  [NUM_VCS];
  bit                     reserve_due    [NUM_VCS];
  int                     ack_timer      [NUM_VCS];
  int                     lookup_wait    [NUM_VCS];
  int                     starve         [NUM_VCS];
  int                     short_quota    [NUM_VCS];
  int                     free_next      [NUM_VCS];
  int                     relookup_due   [NUM_VCS];
  bit                     rerequested    [NUM_VCS];
  logic   [        7:0]   acked_byte     [NUM_VCS];
  int                     relookup_checks = 0;
  int                     relookup_acks = 0;
  int                     grants_total = 0;
  int                     commits_total = 0;
  int                     cancels_total = 0;
  int                     closed_total = 0;
  int                     reads_total = 0;
  int                     spilled_total = 0;
  int                     corrected_seen = 0;
  int                     fatal_seen = 0;
  int                     flushes_seen = 0;
  int                     integrity_seen = 0;
  int                     last_send_cycle = 0;
  int                     last_commit_at = 0;
  int                     watch_commits = 0;
  int                     window_gaps = 0;
  int                     more_checks = 0;
  int                     down_cycles = 0;
  int                     last_vc = 0;
  int                     reads_vc       [NUM_VCS];
  bit                     port_up_q = 1'b0;
  bit                     flush_seen_q = 1'b0;
  bit                     stream_mode = 1'b0;
  logic   [NUM_VCS-1:0]   conn_seen = '0;
  int                     pool_credits   [NUM_VCS];
  int                     first_pool_at  [NUM_VCS];

  rd_launch_t             launch_q;
  rd_commit_t             commit_q;

  assign launch = launch_q;
  assign commit = commit_q;

  function automatic int held(input int v);
    return credits[v] + words[v];
  endfunction

  function automatic int pool_used();
    int total = 0;
    for (int v = 0; v < NUM_VCS; v++) if (held(v) > QUOTA) total += held(v) - QUOTA;
    return total;
  endfunction

  function automatic int share();
    return (int'(share_limit) > MAX_SHARE) ? MAX_SHARE : int'(share_limit);
  endfunction

  // A credit pulse was decided a cycle earlier, under the share limit of then
  int share_seen[3];

  function automatic int recent_share();
    int most = share();
    foreach (share_seen[k]) if (share_seen[k] > most) most = share_seen[k];
    return most;
  endfunction

  function automatic bit chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  // A packet counts once as spilled, at its first loss of any kind
  function automatic bit mark_lost(input int v, input int pkt);
    if (pkt_marked[v].exists(pkt)) return 1'b0;
    pkt_marked[v][pkt] = 1'b1;
    spill_expected[v]++;
    return 1'b1;
  endfunction

  // Discarded second words, each for a packet whose tail left the window.
  // A live packet is one to three tails back. The oldest kept is found from
  // the buffer's own open number, because an output sees it exactly when it
  // is PKT_KEPT tails back, and it is reported only if not yet counted. The
  // outputs count packets that are already forgotten themselves, so those
  // counts are added as they come.
  function automatic second_hits_t report_second();
    second_hits_t hits;
    hits = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      int       kind;
      int       back;
      int       index;
      pkt_seq_t seq;
      if (flush || spilling[v] || ($urandom % 1000) >= second_per_1000) continue;
      kind  = $urandom % 3;
      index = -1;
      if (kind == PKT_LIVE) begin
        back  = ($urandom % 2 == 0) ? 1 : 1 + $urandom % 3;
        index = tails_left[v] - back;
      end else if (kind == PKT_OLDEST) begin
        seq = seq_state.open_seq[v] - pkt_seq_t'(PKT_KEPT);
        for (int k = tails_left[v] - int'(PKT_KEPT) - 1; k <= tails_left[v] - int'(PKT_KEPT) + 1;
             k++)
          if (k >= 0 && pkt_seq_t'(k) == seq) index = k;
      end else begin
        int count = 1 + $urandom % 3;
        hits.late[v] = LATE_W'(count);
        spill_expected[v] += count;
        second_kinds[kind]++;
        continue;
      end
      if (index < 0 || !tail_pkt_at[v].exists(index)) continue;
      if (kind != PKT_LIVE && pkt_marked[v].exists(tail_pkt_at[v][index])) continue;
      seq = pkt_seq_t'(index);
      if (kind == PKT_LIVE) hits.live[v][seq] = 1'b1;
      else hits.oldest[v][seq] = 1'b1;
      second_due_pkt[v] = tail_pkt_at[v][index];
      second_kinds[kind]++;
    end
    return hits;
  endfunction

  function automatic int in_flight(input int v);
    int total = 0;
    foreach (flight[k]) if (flight[k].vc == v) total++;
    return total;
  endfunction

  // Words ahead of the next grant: grants in flight that free their word
  function automatic int flight_words(input int v);
    int total = 0;
    foreach (flight[k]) if (flight[k].vc == v && flight[k].last && !flight[k].cancel) total++;
    return total;
  endfunction

  function automatic bit flight_cancel(input int v);
    foreach (flight[k]) if (flight[k].vc == v && flight[k].cancel) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit front_looked(input int v);
    return model[v].size() > 0 && model[v][0].pkt < lookup_next[v];
  endfunction

  // The allocator's flag: the open packet, or with none open the oldest
  // buffered one, holds its connection. The bench's lookup acknowledge
  // stands for the connection, and a held VC waits for its output VCs.
  function automatic bit conn_model(input int v);
    int pkt;
    if (flush || spilling[v]) return 1'b0;
    if (model[v].size() > 0) pkt = model[v][0].pkt;
    else if (open_packet[v]) pkt = send_pkt[v];
    else return 1'b0;
    if (pkt >= lookup_next[v]) return 1'b0;
    return !(hold_conn[v] && pkt > started_pkt[v]);
  endfunction

  function automatic int window_count(input int v);
    int total = 0;
    for (int k = 0; k < WIN_DEPTH; k++) total += int'(win[v][k].valid);
    return total;
  endfunction

  // ==========================================================================
  // Packet source
  // ==========================================================================
  function automatic void make_packet(input int v, input int words_in_packet = 0);
    int           len;
    int           end_byte;
    entry_t       e;
    logic   [7:0] addr_byte;
    len       = (words_in_packet > 0) ? words_in_packet : 1 + ($urandom % max_len);
    addr_byte = 8'(32 + ($urandom % 224));
    for (int k = 0; k < len; k++) begin
      e.word.data  = {$urandom, $urandom};
      e.word.flag  = '0;
      e.head       = (k == 0);
      e.addr_byte  = e.head ? addr_byte : 8'h00;
      e.tail       = (k == len - 1);
      e.tail_past0 = 1'b0;
      e.close      = 1'b0;
      e.addr       = -1;
      e.flips      = 0;
      if (k == 0) e.word.data[7:0] = addr_byte;
      if (e.tail) begin
        end_byte = (len == 1) ? 1 + ($urandom % 7) : ($urandom % 8);
        for (int b = end_byte; b < BYTES_W; b++) begin
          e.word.flag[b]      = 1'b1;
          e.word.data[8*b+:8] = (b == end_byte) ? 8'(CTRL_EOP) : 8'(CTRL_FILL);
        end
        e.tail_past0 = (end_byte != 0);
      end
      pending[v].push_back(e);
    end
  endfunction

  function automatic entry_t eep_word();
    entry_t e;
    e.word.flag      = '1;
    e.word.data      = '0;
    e.word.data[7:0] = 8'(CTRL_EEP);
    e.head           = 1'b0;
    e.addr_byte      = 8'h00;
    e.tail           = 1'b1;
    e.tail_past0     = 1'b0;
    e.close          = 1'b1;
    e.addr           = -1;
    e.flips          = 0;
    return e;
  endfunction

  // ==========================================================================
  // Per-cycle model
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      send_valid_q <= 1'b0;
      send_close_q <= 1'b0;
      launch_q     <= '0;
      commit_q     <= '0;
      ack          <= '0;
      relookup     <= '0;
      spill        <= '0;
      second_rep   <= '0;
      cut          <= '0;
      port_up_q = 1'b0;
      port_up <= 1'b0;
      connected <= '0;
    end else begin
      step();
    end
  end

  task automatic step();
    entry_t               e;
    read_t                r;
    grant_t               g;
    int                   v;
    int                   chosen;
    int                   decided;
    logic   [NUM_VCS-1:0] ack_d;
    logic   [NUM_VCS-1:0] relookup_d;
    logic   [NUM_VCS-1:0] spill_d;
    second_hits_t         hits;
    int                   front_pkt      [NUM_VCS];
    int                   tail_done      [NUM_VCS];

    // Frees of words committed at the last edge
    for (v = 0; v < NUM_VCS; v++) begin
      words[v] -= free_next[v];
      free_next[v] = 0;
    end

    // A discarded second word belongs to the packet it was reported for
    for (v = 0; v < NUM_VCS; v++) begin
      if (second_due_pkt[v] >= 0) begin
        second_reports++;
        if (mark_lost(v, second_due_pkt[v])) second_counts++;
        second_due_pkt[v] = -1;
      end
    end

    // Credits, void while the port is down
    share_seen[2] = share_seen[1];
    share_seen[1] = share_seen[0];
    share_seen[0] = share();
    down_cycles   = port_up_q ? 0 : down_cycles + 1;
    if (credit != '0 && down_cycles > 1) fail("credit pulse while the port is down");
    for (v = 0; v < NUM_VCS; v++) begin
      if (credit[v] && port_up_q) begin
        if (!(held(v) < QUOTA || (held(v) < QUOTA + recent_share() && pool_used() < POOL))) begin
          fail($sformatf(
               "VC %0d credit beyond its space: held %0d pool %0d", v, held(v), pool_used()));
        end
        // A pool credit was decided with the connected flag of two edges ago
        if (held(v) >= QUOTA) begin
          if (!conn_seen[v]) fail($sformatf("VC %0d pool credit without a connection", v));
          if (pool_credits[v] == 0) first_pool_at[v] = cycle;
          pool_credits[v]++;
        end
        credits[v]++;
      end
    end
    begin
      int total = 0;
      for (v = 0; v < NUM_VCS; v++) begin
        total += held(v);
      end
      if (total > BUF_WORDS) fail($sformatf("credits and words %0d exceed the buffer", total));
    end

    // Credits are issued up to the quota once space is back
    for (v = 0; v < NUM_VCS; v++) begin
      if (port_up_q && !flush && held(v) < QUOTA && !credit[v]) short_quota[v]++;
      else short_quota[v] = 0;
      if (short_quota[v] > CREDIT_LIMIT) fail($sformatf("VC %0d left below its quota", v));
    end

    // Words that left the window without a commit were spilled
    for (v = 0; v < NUM_VCS; v++) begin
      if (spilling[v]) spill_age[v]++;
      if (spilling[v] && model[v].size() > 0 && model[v][0].addr >= 0
          && !(win[v][0].valid && int'(win[v][0].desc.addr) == model[v][0].addr)) begin
        e = model[v].pop_front();
        words[v]--;
        spilled_total++;
        if (e.tail) begin
          spilling[v]      = 1'b0;
          last_tail_pkt[v] = e.pkt;
          oldest_live[v]   = e.pkt + 1;
          tail_pkt_at[v][tails_left[v]++] = e.pkt;
        end
        void'(mark_lost(v, e.pkt));
      end
    end

    if (events.spill) spill_counted[events.spill_vc]++;

    // Windows against the model
    for (v = 0; v < NUM_VCS; v++) begin
      for (int k = 0; k < WIN_DEPTH; k++) begin
        if (win[v][k].valid) begin
          if (model[v].size() <= k) fail($sformatf("VC %0d: window %0d with no word", v, k));
          check_desc(v, k, win[v][k].desc);
        end
      end
      // Entries 0 to 2 filled while the VC holds that many words
      if (v == watch_vc && model[v].size() > 2 && !win[v][2].valid) window_gaps++;
      if (!flush && model[v].size() > 0 && !win[v][0].valid) starve[v]++;
      else starve[v] = 0;
      if (starve[v] > STARVE_LIMIT) fail($sformatf("VC %0d: words but no window", v));
      // A word sent in the last cycle is still on its way in
      if (!flush && !flush_seen_q) begin
        bit expect_more;
        expect_more = model[v].size() - int'(just_sent[v]) > window_count(v);
        if (more[v] != expect_more) begin
          fail($sformatf("VC %0d: more is %b with %0d words and %0d in the window", v, more[v],
                         model[v].size() - int'(just_sent[v]), window_count(v)));
        end
        more_checks++;
      end
    end

    // Read data
    if (rd_data.valid) begin
      if (reads.size() == 0) fail("read data without a launch");
      r = reads.pop_front();
      reads_total++;
      if (r.due != cycle) fail($sformatf("read data in cycle %0d, due %0d", cycle, r.due));
      if (rd_data.ecc_corrected != (r.flips == 1) || rd_data.ecc_fatal != (r.flips == 2)) begin
        fail($sformatf(
             "VC %0d: ECC flags %b%b for %0d flipped bits",
             r.vc,
             rd_data.ecc_corrected,
             rd_data.ecc_fatal,
             r.flips
             ));
      end
      if (events.err_ecc_single != rd_data.ecc_corrected
          || events.err_ecc_double != rd_data.ecc_fatal) begin
        fail("ECC events differ from the read data");
      end
      if (r.flips < 2 && rd_data.word != r.word) begin
        fail($sformatf(
             "VC %0d: read %h_%h, expected %h_%h",
             r.vc,
             rd_data.word.flag,
             rd_data.word.data,
             r.word.flag,
             r.word.data
             ));
      end
      corrected_seen += int'(rd_data.ecc_corrected);
      fatal_seen += int'(rd_data.ecc_fatal);
      // The word is replaced by EEP and the rest of the packet is not sent
      if (rd_data.ecc_fatal && !flush) void'(mark_lost(r.vc, r.pkt));
    end else if (events.err_ecc_single || events.err_ecc_double) begin
      fail("ECC event without read data");
    end
    if (reads.size() > 0 && reads[0].due < cycle) fail("read data missing");

    // Flush after an integrity error
    if (integrity_err) begin
      integrity_seen++;
      if (!events.err_integrity) fail("integrity error without its event");
      if (!allow_flush) fail("unexpected integrity error");
    end
    if (flush && !flush_seen_q) begin
      flushes_seen++;
      flight.delete();
      for (v = 0; v < NUM_VCS; v++) begin
        model[v].delete();
        pending[v].delete();
        words[v]          = 0;
        lookup_next[v]    = send_pkt[v] + 1;
        oldest_live[v]    = send_pkt[v] + 1;
        started_pkt[v]    = send_pkt[v];
        reads_left[v]     = 0;
        open_packet[v]    = 1'b0;
        spilling[v]       = 1'b0;
        reserve_due[v]    = 1'b0;
        last_tail_pkt[v]  = -1;
        tails_left[v]     = 0;
        tail_pkt_at[v].delete();
        second_due_pkt[v] = -1;
        ack_timer[v]      = 0;
        lookup_wait[v]    = 0;
      end
    end
    // The allocator and the outputs see the flush in the same cycles
    if (conn_flush !== flush || seq_state.flush !== flush) begin
      fail($sformatf("flush %b to the allocator and %b to the outputs, %b to rxp", conn_flush,
                     seq_state.flush, flush));
    end
    // The timers abort from the first cycle of the flush, and stop at least
    // three cycles before its end so that the spill requests fall inside it
    if (tmo_flush && !flush) fail("timer aborts asked for outside a flush");
    if (flush && !flush_seen_q && !tmo_flush) fail("timer aborts not asked for at the flush");
    if (flush && !tmo_flush) flush_quiet++;
    if (flush && tmo_flush && flush_quiet != 0) fail("timer aborts asked for again in a flush");
    if (!flush && flush_seen_q) begin
      if (flush_quiet < 3) fail($sformatf("timer aborts stop %0d cycles before the flush ends",
                                          flush_quiet));
      flush_quiet = 0;
    end
    flush_seen_q = flush;

    // The spill is reported from the second cycle after its request to the
    // cycle its tail leaves the window
    for (v = 0; v < NUM_VCS && !flush; v++) begin
      if (spilling_out[v] != (spilling[v] && spill_age[v] >= 2)) begin
        fail($sformatf("VC %0d: spilling reported %b, model spilling %b for %0d cycles", v,
                       spilling_out[v], spilling[v], spill_age[v]));
      end
    end

    // Lookup requests: the oldest packet not looked up, while fewer than two
    // packets are looked up with their tails still buffered
    ack_d      = '0;
    relookup_d = '0;
    spill_d    = '0;
    for (v = 0; v < NUM_VCS && !flush; v++) begin
      if (ack[v]) begin
        if (!req_valid[v]) fail($sformatf("VC %0d: request dropped before its acknowledge", v));
        acked_byte[v] = req_addr_byte[v];
        lookup_next[v]++;
        ack_timer[v] = 0;
      end else if (req_valid[v]) begin
        if (!pkt_byte[v].exists(lookup_next[v])) begin
          fail($sformatf("VC %0d: request with no head", v));
        end
        if (lookup_next[v] - oldest_live[v] >= 2) begin
          fail($sformatf("VC %0d: request while two packets are looked up", v));
        end
        if (req_addr_byte[v] != pkt_byte[v][lookup_next[v]]) begin
          fail($sformatf("VC %0d: request for %h, expected %h", v, req_addr_byte[v],
                         pkt_byte[v][lookup_next[v]]));
        end
        ack_timer[v]++;
        if (ack_timer[v] > int'($urandom % (ack_delay + 1))) ack_d[v] = 1'b1;
      end
      // A head in the window is looked up soon once the limit allows
      begin
        bit head_seen;
        head_seen = 1'b0;
        for (int k = 0; k < WIN_DEPTH; k++) begin
          if (win[v][k].valid && model[v][k].head && model[v][k].pkt == lookup_next[v]) begin
            head_seen = 1'b1;
          end
        end
        if (head_seen && !req_valid[v] && lookup_next[v] - oldest_live[v] < 2
            && relookup_due[v] < 0) begin
          lookup_wait[v]++;
        end else begin
          lookup_wait[v] = 0;
        end
        if (lookup_wait[v] > 3) fail($sformatf("VC %0d: head in the window not looked up", v));
      end
      // A request of this cycle may still name the packet after the one
      // handed back
      if (relookup[v]) lookup_next[v]--;
    end

    // Relookup re-requests
    for (v = 0; v < NUM_VCS; v++) begin
      if (flush) begin
        relookup_due[v] = -1;
        rerequested[v]  = 1'b0;
        continue;
      end
      if (relookup[v]) begin
        relookup_due[v] = cycle + RELOOKUP_LATENCY;
      end else if (relookup_due[v] >= 0) begin
        if (req_valid[v]) begin
          if (req_addr_byte[v] != acked_byte[v]) begin
            fail(
                $sformatf(
                "VC %0d: relookup requested %h, acknowledged %h", v, req_addr_byte[v], acked_byte[v]
                ));
          end
          relookup_due[v] = -1;
          rerequested[v]  = 1'b1;
          relookup_checks++;
        end else if (cycle >= relookup_due[v]) begin
          fail($sformatf("VC %0d: no request %0d cycles after a relookup", v, RELOOKUP_LATENCY));
        end
      end
      // Held until acknowledged
      if (rerequested[v] && !ack[v] && !req_valid[v]) begin
        fail($sformatf("VC %0d: relookup request dropped before its acknowledge", v));
      end
      if (rerequested[v] && ack[v]) begin
        rerequested[v] = 1'b0;
        relookup_acks++;
      end
    end

    // Launch of this cycle: its word is in window entries 0 to 2
    if (launch.valid) begin
      bit seen;
      seen = 1'b0;
      for (int k = 0; k < 3; k++) begin
        if (win[launch.vc][k].valid && win[launch.vc][k].desc.addr == launch.addr) seen = 1'b1;
      end
      if (!seen && !flush) fail($sformatf("VC %0d: launched word %0d left its window",
                                          launch.vc, launch.addr));
    end

    // Matcher: a request formed now, with the veto of now, launches its read
    // in the next cycle and commits one or two cycles after that. Grants in
    // flight that free their word come ahead of it in the window.
    decided = -1;
    launch_q <= '0;
    if (!flush && chance(match_rate)) begin
      int start;
      start = $urandom % NUM_VCS;
      for (int k = 0; k < NUM_VCS && decided < 0; k++) begin
        int n;
        v = (start + k) % NUM_VCS;
        n = flight_words(v);
        if (sink_stall[v] || spilling[v] || flight_cancel(v) || in_flight(v) > 2) continue;
        if (n >= WIN_DEPTH || !win[v][n].valid || model[v].size() <= n) continue;
        if (model[v][n].pkt >= lookup_next[v]) continue;
        if (hold_conn[v] && model[v][n].pkt > started_pkt[v]) continue;
        if (veto[win[v][n].desc.addr[0]]) continue;
        decided = v;
        g.vc     = v;
        g.addr   = int'(win[v][n].desc.addr);
        g.last   = (reads_left[v] == 0);
        g.read   = 1'b1;
        g.cancel = 1'b0;
        if (g.last) begin
          reads_left[v] = chance(mcast_rate) ? 1 + $urandom % 2 : 0;
          if (!stream_mode && n == 0 && in_flight(v) == 0
              && ($urandom % 1000) < cancel_per_1000) begin
            g.cancel = 1'b1;
            cancels_total++;
          end else if (!stream_mode && ($urandom % 1000) < closed_per_1000) begin
            g.read = 1'b0;
            closed_total++;
          end
        end else begin
          reads_left[v]--;
        end
        g.commit_at = cycle + 2 + ((stream_mode || !chance(slow_commit_rate)) ? 0 : 1);
        if (g.last && !g.cancel) begin
          if (g.commit_at <= last_commit_at) g.commit_at = last_commit_at + 1;
          last_commit_at = g.commit_at;
        end
        flight.push_back(g);
        grants_total++;
        if (model[v][n].pkt > started_pkt[v]) started_pkt[v] = model[v][n].pkt;
        if (g.read) begin
          launch_q <= '{valid: 1'b1, vc: VC_W'(v), addr: BUF_ADDR_W'(g.addr)};
          r.vc    = v;
          r.word  = model[v][n].word;
          r.flips = model[v][n].flips;
          r.due   = cycle + 3;
          r.pkt   = model[v][n].pkt;
          reads.push_back(r);
          reads_vc[v]++;
        end
      end
    end

    // Commit of this cycle, then the commit of the next
    for (v = 0; v < NUM_VCS; v++) begin
      front_pkt[v] = model[v].size() > 0 ? model[v][0].pkt : -1;
      tail_done[v] = -1;
    end
    if (commit.valid && !flush) begin
      v = int'(commit.vc);
      if (model[v].size() == 0) fail($sformatf("VC %0d: commit with no word", v));
      e = model[v].pop_front();
      commits_total++;
      if (v == watch_vc) watch_commits++;
      if (e.tail) begin
        last_tail_pkt[v] = e.pkt;
        oldest_live[v]   = e.pkt + 1;
        tail_done[v]     = e.pkt;
        tail_pkt_at[v][tails_left[v]++] = e.pkt;
      end
      free_next[v]++;
    end
    commit_q <= '0;
    for (int k = flight.size() - 1; k >= 0; k--) begin
      if (flight[k].commit_at == cycle + 1 && flight[k].last && !flight[k].cancel) begin
        commit_q <= '{valid: 1'b1, vc: VC_W'(flight[k].vc)};
      end
      if (flight[k].commit_at <= cycle) flight.delete(k);
    end

    for (v = 0; v < NUM_VCS; v++) begin
      bit front_head;
      front_head = model[v].size() > 0 && model[v][0].head;
      if (spill_now[v] && !flush && in_flight(v) == 0 && decided != v) begin
        spill_now[v] = 1'b0;
        spill_d[v]   = 1'b1;
        spilling[v]  = 1'b1;
        spill_age[v] = 0;
      end else if (flush) begin
        spill_now[v] = 1'b0;
      end else if (!spilling[v] && front_head && front_looked(v) && !ack_d[v]
          && in_flight(v) == 0 && decided != v && model[v][0].addr >= 0
          && model[v][0].pkt > started_pkt[v] && chance(
              spill_rate
          )) begin
        spill_d[v]   = 1'b1;
        spilling[v]  = 1'b1;
        spill_age[v] = 0;
      end else if (!spilling[v] && lookup_next[v] > oldest_live[v] && !ack_d[v]
                   && lookup_next[v] - 1 > started_pkt[v] && !relookup[v]
                   && relookup_due[v] < 0 && !rerequested[v] && chance(
              relookup_rate
          )) begin
        relookup_d[v] = 1'b1;
      end
    end
    ack      <= ack_d;
    relookup <= relookup_d;
    spill    <= spill_d;

    // Connected flags from the state after this cycle
    conn_seen = connected;
    for (v = 0; v < NUM_VCS; v++) begin
      connected[v] <= conn_model(v);
    end

    // A VC being spilled is left out, because its tail leaves the window a
    // cycle before the model sees it. A lost branch names the packet at the
    // front before this cycle's pops, as the allocator sees it a cycle
    // before the buffer.
    hits = report_second();
    for (v = 0; v < NUM_VCS; v++) begin
      bit cut_now;
      bit tail_cut;
      cut_now = !flush && !allow_flush && !spilling[v] && front_pkt[v] >= 0
             && ($urandom % 1000) < cut_per_1000;

      // A branch lost as its tail leaves, with the tail also dropped at the
      // output, as when the output port falls under the tail
      tail_cut = !flush && !allow_flush && !spilling[v] && tail_done[v] >= 0
              && second_due_pkt[v] < 0 && ($urandom % 100) < tail_cut_per_100;
      if (tail_cut) begin
        cut_now = 1'b1;
        hits.live[v][pkt_seq_t'(tails_left[v] - 1)] = 1'b1;
        second_due_pkt[v] = tail_done[v];
      end

      cut[v] <= cut_now;
      if (cut_now) begin
        cut_reports++;
        if (tail_done[v] == front_pkt[v]) cut_at_tail++;
        if (mark_lost(v, front_pkt[v])) cut_counts++;
      end
    end
    second_rep <= hits;

    // Port state as rxp reports it: down while the link is down or flushed
    if (port_up_q && (!link_up || flush)) begin
      for (v = 0; v < NUM_VCS; v++) begin
        credits[v] = 0;
        if (open_packet[v] && !flush) reserve_due[v] = 1'b1;
        if (open_packet[v]) begin
          while (pending[v].size() > 0 && !pending[v][0].head) void'(pending[v].pop_front());
        end
        open_packet[v] = 1'b0;
      end
    end
    port_up_q = link_up && !flush;
    port_up <= port_up_q;

    // Source: one word per cycle, on credit, or a reserve EEP while down
    for (v = 0; v < NUM_VCS; v++) just_sent[v] = 1'b0;
    chosen = -1;
    if (!flush) begin
      int start;
      start = $urandom % NUM_VCS;
      for (int k = 0; k < NUM_VCS; k++) begin
        v = (start + k) % NUM_VCS;
        if (chosen < 0 && reserve_due[v]) chosen = v;
      end
    end
    if (chosen >= 0) begin
      v = chosen;
      reserve_due[v] = 1'b0;
      send(v, eep_word());
    end else if (port_up_q && chance(src_rate)) begin
      int start;
      start = src_rr ? last_vc + 1 : $urandom % NUM_VCS;
      for (int k = 0; k < NUM_VCS; k++) begin
        v = (start + k) % NUM_VCS;
        if (src_on[v] && pending[v].size() == 0 && !open_packet[v]) make_packet(v, fixed_len);
        if (chosen < 0 && !src_pause[v] && credits[v] > 0 && pending[v].size() > 0
            && sent[v] < src_limit[v]) begin
          chosen = v;
        end
      end
      if (chosen >= 0) begin
        v = chosen;
        last_vc = v;
        credits[v]--;
        send(v, pending[v].pop_front());
      end
    end
    if (chosen < 0) send_valid_q <= 1'b0;
  endtask

  task automatic send(input int v, input entry_t e);
    send_valid_q      <= 1'b1;
    send_vc_q         <= VC_W'(v);
    send_word_q       <= e.word;
    send_head_q       <= e.head;
    send_addr_byte_q  <= e.addr_byte;
    send_tail_q       <= e.tail;
    send_tail_past0_q <= e.tail_past0;
    send_close_q      <= e.close;
    if (e.head) begin
      send_pkt[v]++;
      pkt_byte[v][send_pkt[v]] = e.addr_byte;
    end
    e.pkt = send_pkt[v];
    model[v].push_back(e);
    words[v]++;
    sent[v]++;
    just_sent[v]    = 1'b1;
    open_packet[v]  = !e.tail;
    last_send_cycle = cycle;
  endtask

  function automatic void check_desc(input int v, input int index, input desc_t d);
    entry_t e;
    e = model[v][index];
    if (d.head != e.head || d.tail != e.tail || d.tail_past0 != e.tail_past0
        || (e.head && d.addr_byte != e.addr_byte)) begin
      fail($sformatf(
           "VC %0d: window %0d descriptor %p, expected head %b %h tail %b %b",
           v,
           index,
           d,
           e.head,
           e.addr_byte,
           e.tail,
           e.tail_past0
           ));
    end
    if (e.addr >= 0 && e.addr != int'(d.addr)) begin
      fail($sformatf("VC %0d: word moved from %0d to %0d", v, e.addr, d.addr));
    end
    model[v][index].addr = int'(d.addr);
  endfunction

  // ==========================================================================
  // Phase helpers
  // ==========================================================================
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic int buffered();
    int total = 0;
    for (int v = 0; v < NUM_VCS; v++) total += model[v].size();
    return total;
  endfunction

  function automatic bit all_pending_sent();
    for (int v = 0; v < NUM_VCS; v++) if (pending[v].size() > 0 || open_packet[v]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic set_all(input bit on, input bit stall);
    for (int v = 0; v < NUM_VCS; v++) begin
      src_on[v]     = on;
      src_pause[v]  = 1'b0;
      src_limit[v]  = 32'h7fff_ffff;
      sink_stall[v] = stall;
      hold_conn[v]  = 1'b0;
    end
  endtask

  // Credits issued while a VC was connected stay with it, so a phase that
  // needs the pool shared afresh bounces the link first
  task automatic drop_credits();
    link_up = 1'b0;
    wait_cycles(10);
    link_up = 1'b1;
    wait_cycles(40);
  endtask

  // Stop new packets, let open ones finish, and read everything out
  task automatic drain(input string name);
    int start;
    start = cycle;
    for (int v = 0; v < NUM_VCS; v++) begin
      src_on[v]     = 1'b0;
      src_pause[v]  = 1'b0;
      src_limit[v]  = 32'h7fff_ffff;
      sink_stall[v] = 1'b0;
      hold_conn[v]  = 1'b0;
    end
    match_rate = 100;
    spill_rate = 0;
    while (!(all_pending_sent() && buffered() == 0 && reads.size() == 0)) begin
      @(posedge clk);
      if (cycle - start > 20_000) fail($sformatf("%s: buffer does not drain", name));
    end
    wait_cycles(40);
    check_idle(name);
  endtask

  // With the buffer empty no VC is connected, so every VC is credited to
  // its quota and no further. Pool credits issued before stay out.
  task automatic check_idle(input string name);
    int total;
    int settled;
    for (int t = 0; t < 100; t++) begin
      bit short;
      short = 1'b0;
      for (int v = 0; v < NUM_VCS; v++) if (credits[v] < QUOTA) short = 1'b1;
      if (!short) break;
      @(posedge clk);
    end
    wait_cycles(4);
    settled = 0;
    for (int v = 0; v < NUM_VCS; v++) settled += credits[v];
    wait_cycles(40);
    total = 0;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (words[v] != 0) fail($sformatf("%s: VC %0d still holds %0d words", name, v, words[v]));
      if (credits[v] < QUOTA) fail($sformatf("%s: VC %0d has %0d credits", name, v, credits[v]));
      total += credits[v];
    end
    if (total != settled) begin
      fail($sformatf("%s: %0d credits issued to idle VCs", name, total - settled));
    end
    if (total > NUM_VCS * QUOTA + POOL) begin
      fail($sformatf("%s: %0d credits out when idle", name, total));
    end
    if (veto != '0) fail($sformatf("%s: bank veto %b with nothing waiting", name, veto));
    for (int v = 0; v < NUM_VCS; v++) begin
      if (spill_counted[v] != spill_expected[v]) begin
        fail($sformatf("%s: VC %0d counted %0d spilled packets, expected %0d", name, v,
                       spill_counted[v], spill_expected[v]));
      end
    end
    $display("[%0d] %s done: %0d grants, %0d commits, %0d reads, %0d spilled", cycle, name,
             grants_total, commits_total, reads_total, spilled_total);
  endtask

  // Flip bits of a buffered word through the RAM wrapper
  task automatic flip_word(input int address, input int bit_index);
    int unsigned index;
    index = unsigned'(address) >> 1;
    @(negedge clk);
`ifndef GRM_GATES
    if (address % 2 == 0) dut.g_bank[0].u_ram.flip_bit(index, unsigned'(bit_index));
    else dut.g_bank[1].u_ram.flip_bit(index, unsigned'(bit_index));
`endif
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================
  task automatic phase_basic();
    set_all(1'b1, 1'b0);
    src_rate        = 60;
    match_rate      = 70;
    cancel_per_1000 = 30;
    closed_per_1000 = 20;
    wait_cycles(3000);
    cancel_per_1000 = 0;
    closed_per_1000 = 0;
    drain("basic");
    if (cancels_total == 0 || closed_total == 0) fail("basic: no cancelled or closed grant");
  endtask

  // One VC granted every cycle: from its prefetch queue and from the link RAM
  task automatic phase_stream();
    int start;
    int idle;
    int packets;
    set_all(1'b0, 1'b0);
    ack_delay       = 0;
    max_len         = 16;
    src_on[2]       = 1'b1;
    src_rate        = 100;
    sink_stall[2]   = 1'b1;
    // Idle VCs hold their part of the pool, so the backlog ends when the
    // source runs out of credit
    last_send_cycle = cycle;
    while (cycle - last_send_cycle < 30) @(posedge clk);
    if (model[2].size() < 32) fail($sformatf("stream: backlog of %0d words", model[2].size()));
    src_on[2]    = 1'b0;
    src_pause[2] = 1'b1;
    wait_cycles(20);
    packets = 0;
    foreach (model[2][k]) packets += int'(model[2][k].head);
    stream_mode   = 1'b1;
    match_rate    = 100;
    watch_commits = 0;
    window_gaps   = 0;
    watch_vc      = 2;
    start         = cycle;
    sink_stall[2] = 1'b0;
    while (model[2].size() > 0) @(posedge clk);
    watch_vc = -1;
    idle     = (cycle - start) - watch_commits;
    $display("[%0d] stream: %0d commits of %0d packets in %0d cycles, %0d window gaps", cycle,
             watch_commits, packets, cycle - start, window_gaps);
    // The first commit comes three cycles after the start, and a head can
    // wait for the lookup that the packet two ahead held back
    if (idle > 4 + 2 * packets) fail($sformatf("stream: %0d idle cycles", idle));
    if (window_gaps > 2) fail("stream: window entry 2 missing while words wait");

    src_on[2]    = 1'b1;
    src_pause[2] = 1'b0;
    wait_cycles(200);
    watch_vc      = 2;
    watch_commits = 0;
    wait_cycles(1000);
    watch_vc = -1;
    $display("[%0d] stream: %0d commits in 1000 cycles from a live source", cycle, watch_commits);
    if (watch_commits < 850) fail("stream: live VC below line rate");

    // Long packets take the lookups out of the way, so every cycle commits
    fixed_len = 32;
    wait_cycles(100);
    watch_vc      = 2;
    watch_commits = 0;
    window_gaps   = 0;
    wait_cycles(500);
    watch_vc = -1;
    $display("[%0d] stream: %0d commits of long packets in 500 cycles, %0d window gaps", cycle,
             watch_commits, window_gaps);
    if (watch_commits < 495) fail("stream: long packets below one commit per cycle");
    fixed_len = 0;
    stream_mode = 1'b0;
    ack_delay   = 2;
    max_len     = 8;
    drain("stream");
  endtask

  // DR-1: one VC flowing, one stalled, writes alternating, buffer near full
  task automatic phase_dr1();
    int reads_before;
    set_all(1'b0, 1'b1);
    drop_credits();
    share_limit = SHARE_W'(50);
    src_rate    = 100;
    for (int v = 2; v < NUM_VCS; v++) src_on[v] = 1'b1;
    last_send_cycle = cycle;
    while (cycle - last_send_cycle < 50) @(posedge clk);
    for (int v = 2; v < NUM_VCS; v++) src_on[v] = 1'b0;
    $display("[%0d] dr1: %0d words buffered before the pattern", cycle, buffered());
    sink_stall[0] = 1'b0;
    src_on[0]     = 1'b1;
    src_on[1]     = 1'b1;
    src_rr        = 1'b1;
    reads_before  = reads_vc[0];
    wait_cycles(3000);
    $display("[%0d] dr1: %0d words buffered, VC 1 holds %0d, %0d reads of VC 0", cycle, buffered(),
             words[1], reads_vc[0] - reads_before);
    if (buffered() < 420) fail("dr1: buffer not near full");
    if (words[1] < QUOTA + 40) fail("dr1: stalled VC did not fill");
    if (reads_vc[0] - reads_before < 1000) fail("dr1: reads of the flowing VC stopped");
    src_rr      = 1'b0;
    share_limit = SHARE_W'(MAX_SHARE);
    drain("dr1");
  endtask

  // Seven VCs fill their quotas and the pool, the eighth holds 12 words with
  // credits unused and a paused source; reads must go on
  task automatic phase_eighth();
    int reads_before;
    set_all(1'b0, 1'b1);
    src_rate = 100;
    max_len  = 16;
    for (int v = 0; v < NUM_VCS; v++) src_on[v] = 1'b1;
    src_limit[NUM_VCS-1] = sent[NUM_VCS-1] + 12;
    last_send_cycle = cycle;
    while (cycle - last_send_cycle < 50) @(posedge clk);
    $display("[%0d] eighth: %0d words buffered, VC %0d holds %0d words and %0d credits", cycle,
             buffered(), NUM_VCS - 1, words[NUM_VCS-1], credits[NUM_VCS-1]);
    if (words[NUM_VCS-1] != 12 || credits[NUM_VCS-1] < 4) fail("eighth: setup not reached");
    if (pool_used() < POOL) fail($sformatf("eighth: pool not full (%0d)", pool_used()));
    if (veto != '0) fail($sformatf("eighth: bank veto %b with no word waiting", veto));
    reads_before = reads_total;
    for (int v = 0; v < NUM_VCS; v++) sink_stall[v] = 1'b0;
    wait_cycles(200);
    if (reads_total - reads_before < 150) fail("eighth: reads stopped");
    max_len = 8;
    drain("eighth");
  endtask

  // PR-2: an empty VC and a waiting VC are credited to their quota and no
  // further, and a VC is credited from the pool from the cycle after its
  // connection
  task automatic phase_pool_rule();
    int v_wait;
    int v_flow;
    int flow_before;
    int connect_at;
    v_wait = 3;
    v_flow = 5;
    set_all(1'b0, 1'b0);

    // Every VC starts again from zero credits and is empty
    drop_credits();
    wait_cycles(160);
    for (int v = 0; v < NUM_VCS; v++) begin
      if (credits[v] != QUOTA) fail($sformatf("pool rule: empty VC %0d has %0d credits", v,
                                              credits[v]));
    end

    // A long packet waits for its output VCs while another VC flows
    hold_conn[v_wait] = 1'b1;
    make_packet(v_wait, 100);
    fixed_len = 40;
    src_on[v_flow] = 1'b1;
    src_rate = 100;
    flow_before = pool_credits[v_flow];
    pool_credits[v_wait] = 0;
    for (int t = 0; t < 400; t++) begin
      @(posedge clk);
      if (held(v_wait) > QUOTA) fail($sformatf("pool rule: waiting VC holds %0d", held(v_wait)));
    end
    $display("[%0d] pool rule: waiting VC holds %0d words and %0d credits, flowing VC took %0d pool credits",
             cycle, words[v_wait], credits[v_wait], pool_credits[v_flow] - flow_before);
    if (words[v_wait] != QUOTA || pool_credits[v_wait] != 0) fail("pool rule: waiting VC not at its quota");
    if (pool_credits[v_flow] - flow_before < 100) fail("pool rule: flowing VC not credited from the pool");
    src_on[v_flow] = 1'b0;
    fixed_len = 0;
    while (model[v_flow].size() > 0 || open_packet[v_flow] || pending[v_flow].size() > 0) @(posedge clk);
    wait_cycles(20);

    // The flag rises at the next edge and the first pool credit follows a cycle later
    @(negedge clk);
    hold_conn[v_wait] = 1'b0;
    connect_at = cycle;
    wait_cycles(10);
    $display("[%0d] pool rule: connected in cycle %0d, first pool credit in cycle %0d", cycle,
             connect_at, first_pool_at[v_wait] - 1);
    if (pool_credits[v_wait] == 0 || first_pool_at[v_wait] != connect_at + 2) begin
      fail("pool rule: pool credit not in the cycle after the connection");
    end
    drain("pool rule");
  endtask

  // PR-4: every credit lands and the buffer fills, then the sinks open with
  // the codec holding credits it does not use, and the buffer must drain
  task automatic phase_full();
    int start;
    set_all(1'b1, 1'b1);
    src_rate = 100;
    max_len  = 16;
    last_send_cycle = cycle;
    while (cycle - last_send_cycle < 50) @(posedge clk);
    // The netlist has no free-word count to show
`ifndef GRM_GATES
    $display("[%0d] full: %0d words buffered, %0d free in the banks", cycle, buffered(),
             dut.free_words);
`else
    $display("[%0d] full: %0d words buffered", cycle, buffered());
`endif
    if (buffered() != NUM_VCS * QUOTA + POOL) fail("full: every credit did not land");
    if (veto != '0) fail($sformatf("full: bank veto %b with no word waiting", veto));
    for (int v = 0; v < NUM_VCS; v++) begin
      src_on[v]     = 1'b0;
      sink_stall[v] = 1'b0;
    end
    start = cycle;
    while (buffered() > 0) begin
      @(posedge clk);
      if (cycle - start > 2000) fail("full: buffer does not drain");
    end
    $display("[%0d] full: drained in %0d cycles", cycle, cycle - start);

    // Same again, but the sources stop with credits left over
    for (int v = 0; v < NUM_VCS; v++) begin
      src_on[v]     = 1'b1;
      sink_stall[v] = 1'b1;
    end
    last_send_cycle = cycle;
    while (buffered() < NUM_VCS * QUOTA + POOL - 24) begin
      @(posedge clk);
      if (cycle - last_send_cycle > 50) fail("full: buffer does not fill");
    end
    for (int v = 0; v < NUM_VCS; v++) src_pause[v] = 1'b1;
    wait_cycles(20);
    begin
      int outstanding;
      outstanding = 0;
      for (int v = 0; v < NUM_VCS; v++) outstanding += credits[v];
      $display("[%0d] full: %0d words buffered, %0d credits unused", cycle, buffered(), outstanding);
      if (outstanding == 0) fail("full: no credit left unused");
    end
    for (int v = 0; v < NUM_VCS; v++) sink_stall[v] = 1'b0;
    start = cycle;
    while (buffered() > 0) begin
      @(posedge clk);
      if (cycle - start > 2000) fail("full: buffer with unused credits does not drain");
    end
    max_len = 8;
    drain("full");
  endtask

  // Single and double bit errors in buffered words
  task automatic phase_ecc();
    int address;
    int v;
    int counted;
    v = 3;
    counted = spill_expected[v];
    set_all(1'b0, 1'b1);
    src_on[v] = 1'b1;
    while (model[v].size() < 6 || model[v][1].addr < 0) @(posedge clk);
    src_on[v] = 1'b0;
    address   = model[v][0].addr;
    flip_word(address, $urandom % ECC_WORD_W);
    model[v][0].flips = 1;
    address = model[v][1].addr;
    flip_word(address, 5);
    flip_word(address, 77);
    model[v][1].flips = 2;
    mcast_rate = 50;
    drain("ecc");
    mcast_rate = 0;
    if (corrected_seen == 0 || fatal_seen == 0) fail("ecc: errors not reported");
    if (spill_expected[v] - counted != 1) fail("ecc: the packet of the bad word not spilled once");
  endtask

  // Spill of a whole packet, and of an open packet whose source stopped
  task automatic phase_spill();
    int v;
    int start;
    int gone;
    int counted;
    v = 4;
    counted = spill_expected[v];
    set_all(1'b0, 1'b1);
    make_packet(v, 20);
    src_pause[v] = 1'b0;
    while (pending[v].size() > 0) @(posedge clk);
    while (!front_looked(v)) @(posedge clk);
    wait_cycles(5);
    gone = spilled_total;
    start = cycle;
    spill_now[v] = 1'b1;
    while (spilling[v] || spill_now[v]) begin
      @(posedge clk);
      if (cycle - start > 200) fail("spill: packet not discarded");
    end
    $display("[%0d] spill: %0d words in %0d cycles", cycle, spilled_total - gone, cycle - start);
    if (spilled_total - gone != 20) fail("spill: wrong number of words discarded");
    if (cycle - start > 2 * 20 + 12) fail("spill: slower than a word every two cycles");
    wait_cycles(20);
    check_idle("spill whole");

    // Open packet: head and two words granted, then the source stops
    make_packet(v, 7);
    src_limit[v]  = sent[v] + 3;
    sink_stall[v] = 1'b0;
    while (model[v].size() > 0 || sent[v] < src_limit[v]) @(posedge clk);
    sink_stall[v] = 1'b1;
    wait_cycles(5);
    gone         = spilled_total;
    spill_now[v] = 1'b1;
    wait_cycles(3);
    src_limit[v] = 32'h7fff_ffff;
    make_packet(v, 3);
    start = cycle;
    while (spilling[v]) begin
      @(posedge clk);
      if (cycle - start > 200) fail("spill: open packet not discarded");
    end
    if (spilled_total - gone != 4) fail("spill: open packet not discarded to its tail");
    drain("spill");
    if (spill_expected[v] - counted != 2) fail("spill: two spilled packets expected");
  endtask

  // One VC granted and one spilled in the same cycles drain their queues
  // faster than the single link read refills them, so a word leaves while
  // its link entry is still unread; new traffic then reuses freed words
  task automatic phase_chase();
    int deferred;
    deferred = 0;
    set_all(1'b0, 1'b1);
    src_rate  = 100;
    max_len   = 16;
    src_on[0] = 1'b1;
    src_on[2] = 1'b1;
    for (int k = 0; k < 3; k++) make_packet(1, 24);
    last_send_cycle = cycle;
    while (cycle - last_send_cycle < 30) @(posedge clk);
    src_on[0]    = 1'b0;
    src_on[2]    = 1'b0;
    src_pause[0] = 1'b1;
    src_pause[2] = 1'b1;
    while (!front_looked(1)) @(posedge clk);
    // VCs 0 and 2 are granted at random, the others fill up and so take
    // freed words
    for (int v = 3; v < NUM_VCS; v++) src_on[v] = 1'b1;
    match_rate    = 70;
    sink_stall[0] = 1'b0;
    sink_stall[2] = 1'b0;
    for (int k = 0; k < 3; k++) begin
      spill_now[1] = 1'b1;
      while (spill_now[1] || spilling[1]) begin
        @(posedge clk);
`ifndef GRM_GATES
        deferred += $countones(dut.u_lists.defer_valid_q);
`endif
      end
      while (!front_looked(1) && model[1].size() > 0) @(posedge clk);
    end
    src_pause[0] = 1'b0;
    src_pause[2] = 1'b0;
    $display("[%0d] chase: %0d cycles with a deferred free", cycle, deferred);
`ifndef GRM_GATES
    if (deferred == 0) fail("chase: no free had to wait for its link entry");
`endif
    max_len = 8;
    drain("chase");
  endtask

  // Port down with words buffered: open packets end in the reserve word
  task automatic phase_port_down();
    set_all(1'b1, 1'b1);
    src_rate = 100;
    max_len  = 12;
    wait_cycles(300);
    link_up = 1'b0;
    wait_cycles(30);
    if (buffered() == 0) fail("port down: nothing buffered");
    set_all(1'b0, 1'b0);
    wait_cycles(800);
    if (buffered() != 0) fail("port down: buffered words do not drain");
    link_up = 1'b1;
    max_len = 8;
    drain("port down");
  endtask

  // Integrity errors: a bad link entry, then a word freed twice
  task automatic phase_integrity();
    int v;
    int flushes;
    int index;
    v = 5;
    allow_flush = 1'b1;
    flushes = flushes_seen;
    set_all(1'b0, 1'b1);
    src_on[v] = 1'b1;
    src_rate  = 100;
    while (model[v].size() < 12) @(posedge clk);
    src_on[v] = 1'b0;
    wait_cycles(10);
    @(negedge clk);
`ifndef GRM_GATES
    for (int unsigned address = 0; address < BUF_WORDS; address++) begin
      dut.u_lists.u_link_ram.flip_bit(address, 3);
    end
`endif
    sink_stall[v] = 1'b0;
    while (flushes_seen == flushes) @(posedge clk);
    while (flush) @(posedge clk);
    wait_cycles(10);
    if (integrity_seen != 1) fail("integrity: link error not reported once");
    drain("integrity link");

    // A word in use marked free is freed twice when it leaves
    src_on[v]     = 1'b1;
    sink_stall[v] = 1'b1;
    while (model[v].size() < 4 || model[v][0].addr < 0) @(posedge clk);
    src_on[v] = 1'b0;
    wait_cycles(20);
    index = model[v][0].addr / 2;
    @(negedge clk);
`ifndef GRM_GATES
    if (model[v][0].addr % 2 == 0) dut.g_free[0].u_free.free_map_q[index] = 1'b1;
    else dut.g_free[1].u_free.free_map_q[index] = 1'b1;
`endif
    sink_stall[v] = 1'b0;
    flushes = flushes_seen;
    while (model[v].size() > 0 || reads.size() > 0) @(posedge clk);
    wait_cycles(10);
    if (flushes_seen == flushes) fail("integrity: double free missed");
    while (flush) @(posedge clk);
    wait_cycles(10);
    if (integrity_seen != 2) fail("integrity: double free not reported once");
    allow_flush = 1'b0;
    drain("integrity free");
  endtask

  // Everything at random
  task automatic phase_random(input int cycles);
    int share_pick;
    set_all(1'b1, 1'b0);
    relookup_rate   = 5;
    mcast_rate      = 20;
    ack_delay       = 4;
    second_per_1000 = 4;
    cut_per_1000    = 3;
    tail_cut_per_100 = 5;
    cancel_per_1000 = 10;
    closed_per_1000 = 5;
    for (int t = 0; t < cycles; t += 500) begin
      src_rate   = 30 + $urandom % 71;
      match_rate = 30 + $urandom % 71;
      spill_rate = ($urandom % 4 == 0) ? 2 : 0;
      for (int v = 0; v < NUM_VCS; v++) begin
        sink_stall[v] = ($urandom % 4 == 0);
        hold_conn[v]  = ($urandom % 6 == 0);
      end
      share_pick = $urandom % 4;
      if (share_pick == 0) share_limit = SHARE_W'(127);
      else if (share_pick == 1) share_limit = SHARE_W'(8 + $urandom % 40);
      else share_limit = SHARE_W'(MAX_SHARE);
      if ($urandom % 8 == 0) begin
        link_up = 1'b0;
        wait_cycles(20 + $urandom % 40);
        link_up = 1'b1;
      end
      wait_cycles(500);
    end
    relookup_rate   = 0;
    mcast_rate      = 0;
    ack_delay       = 2;
    second_per_1000 = 0;
    cut_per_1000    = 0;
    tail_cut_per_100 = 0;
    cancel_per_1000 = 0;
    closed_per_1000 = 0;
    share_limit     = SHARE_W'(MAX_SHARE);
    drain("random");
    $display("[%0d] random: %0d discarded second words reported, %0d counted", cycle,
             second_reports, second_counts);
    if (second_counts == 0 || second_reports == second_counts)
      fail("random: no second word reported twice for one packet");
    $display("[%0d] random: second words of live %0d, oldest %0d and gone %0d packets", cycle,
             second_kinds[PKT_LIVE], second_kinds[PKT_OLDEST], second_kinds[PKT_GONE]);
    if (second_kinds[PKT_LIVE] == 0 || second_kinds[PKT_OLDEST] == 0 ||
        second_kinds[PKT_GONE] == 0)
      fail("random: a packet age of discarded second words was never reported");
    $display("[%0d] random: %0d lost branches reported, %0d counted", cycle, cut_reports,
             cut_counts);
    if (cut_counts == 0 || cut_reports == cut_counts)
      fail("random: no packet lost two branches");
    $display("[%0d] random: %0d lost branches in the cycle of their tail", cycle, cut_at_tail);
    if (cut_at_tail == 0) fail("random: no branch lost in the cycle of its tail");
    $display("[%0d] random: %0d relookups requested again, %0d acknowledged", cycle,
             relookup_checks, relookup_acks);
    if (relookup_checks == 0 || relookup_acks == 0) fail("random: no relookup checked");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int v = 0; v < NUM_VCS; v++) begin
      credits[v]      = 0;
      words[v]        = 0;
      sent[v]         = 0;
      lookup_next[v]  = 1;
      oldest_live[v]  = 1;
      started_pkt[v]  = 0;
      reads_left[v]   = 0;
      lookup_wait[v]  = 0;
      free_next[v]    = 0;
      relookup_due[v] = -1;
      rerequested[v]  = 1'b0;
      send_pkt[v]      = 0;
      last_tail_pkt[v] = -1;
      tails_left[v]     = 0;
      second_due_pkt[v] = -1;
      pool_credits[v]   = 0;
      first_pool_at[v]  = -1;
    end
    foreach (second_kinds[k]) second_kinds[k] = 0;
    set_all(1'b0, 1'b0);
    share_limit = SHARE_W'(MAX_SHARE);
    rst_n       = 1'b0;
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(40);
    check_idle("reset");

    phase_basic();
    phase_stream();
    phase_dr1();
    phase_eighth();
    phase_pool_rule();
    phase_full();
    // Errors are injected through the RTL's RAM models and free map, which
    // the synthesized netlist does not have
`ifndef GRM_GATES
    phase_ecc();
`endif
    phase_spill();
    phase_chase();
    phase_port_down();
`ifndef GRM_GATES
    phase_integrity();
`endif
    phase_random(20_000);

    $display("TEST PASSED (seed %0d, %0d cycles, %0d reads)", seed, cycle, reads_total);
    $finish;
  end

endmodule
