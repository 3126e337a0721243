// ============================================================================
// tb_xsch.sv : connection allocator and matcher unit test
// ============================================================================

module tb_xsch;

  import grm_pkg::*;
  import grm_sched_pkg::*;

  localparam int P = NUM_PORTS;
  localparam int V = NUM_VCS;
  localparam int MAX_PKTS = 8192;
  localparam int WATCHDOG = 4000;
  localparam int PHASE_LIMIT = 400000;
  localparam int VC_BACKLOG = 24;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  lookup_res_t   [ NUM_LOOKUPS-1:0]                hdr_conn_result;
  logic          [COMMIT_CNT_W-1:0]                commit_cnt;
  logic          [MCAST_WAIT_W-1:0]                mcast_wait;
  logic          [           P-1:0]                port_up;
  logic          [           P-1:0][        V-1:0] relookup;
  logic          [           P-1:0][        V-1:0] spill;
  conn_t         [           P-1:0][        V-1:0] conn;
  conn_t         [           P-1:0][        V-1:0] conn_next;
  release_t      [           P-1:0]                release_s5;
  conn_done_t    [           P-1:0]                done_s5;
  close_branch_t [           P-1:0]                close;
  src_abort_t    [           P-1:0]                abort;
  logic          [           P-1:0][        V-1:0] src_run;
  logic          [           P-1:0][        V-1:0] sink_run;
  win_entry_t    [           P-1:0][        V-1:0] win0;
  win_entry_t    [           P-1:0][        V-1:0] win1;
  logic          [           P-1:0][NUM_BANKS-1:0] veto;
  logic          [           P-1:0][        V-1:0] codec_credit;
  logic          [           P-1:0][        V-1:0] txp_credit;
  rd_grant_t     [           P-1:0]                rd;
  out_grant_t    [           P-1:0]                grant;

  assign port_up = '1;
  assign abort   = '0;

  // Live inverse VN table, even parity
  vn_inv_entry_t [P-1:0][NUM_VNS-1:0] vn_inv;

  grm_conn u_conn (
      .clk                 (clk),
      .rst_n               (rst_n),
      .hdr_conn_result     (hdr_conn_result),
      .cfg_conn_commit_cnt (commit_cnt),
      .cfg_conn_mcast_wait (mcast_wait),
      .cfg_conn_vn_inv     (vn_inv),
      .port_up             (port_up),
      .conn_ibuf_relookup  (relookup),
      .conn_ibuf_spill     (spill),
      .conn_xsch_conn      (conn),
      .conn_xsch_next      (conn_next),
      .xsch_conn_release_s5(release_s5),
      .xsch_conn_done_s5   (done_s5),
      .tmo_conn_close      (close),
      .tmo_conn_abort      (abort),
      .ibuf_conn_spilling  ('0),
      .conn_ibuf_cut       (),
      .conn_stat_events    ()
  );

  grm_xsch u_xsch (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .conn_xsch_conn        (conn),
      .conn_xsch_next        (conn_next),
      .ibuf_xsch_win0        (win0),
      .ibuf_xsch_win1        (win1),
      .ibuf_xsch_bank_veto   (veto),
      .codec_xsch_credit     (codec_credit),
      .txp_xsch_credit_return(txp_credit),
      .port_up               (port_up),
      .tmo_xsch_close        (close),
      .tmo_xsch_abort        (abort),
      .xsch_ibuf_rd_s5       (rd),
      .xsch_conn_release_s5  (release_s5),
      .xsch_conn_done_s5     (done_s5),
      .xsch_xbar_grant_s5    (grant),
      .xsch_tmo_src_run      (src_run),
      .xsch_tmo_sink_run     (sink_run)
  );

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  int unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int rnd(int n);
    return int'(rand32() % n);
  endfunction

  function automatic bit chance(int pct);
    return rnd(100) < pct;
  endfunction

  // ==========================================================================
  // Test configuration of one phase
  // ==========================================================================
  string phase_name;
  int    cfg_pkts;
  int    cfg_single_pct;
  int    cfg_mcast_pct;
  int    cfg_del_pct;
  int    cfg_len_min;
  int    cfg_len_max;
  int    cfg_arrive_pct;
  int    cfg_cap_min;
  int    cfg_cap_max;
  int    cfg_drain_min;
  int    cfg_stall_pct;
  int    cfg_veto_pct;
  int    cfg_commit_gap;
  int    cfg_close_pct;
  int    cfg_bad_pct;
  int    cfg_pattern;  // 0 random, 1 permutation, 2 alternating pairs
  int    cfg_active_ports;

  // ==========================================================================
  // Scoreboard state
  // ==========================================================================
  typedef struct {
    int wid;
    int pkt;
    int idx;
    int addr;
    bit head;
    bit tail;
    bit past0;
  } word_rec_t;

  typedef struct {
    bit        valid;
    int        vc;
    bit        last;
    word_rec_t word;
  } read_rec_t;

  bit                  tb_active;
  int                  cycle;
  int                  num_pkts;
  int                  num_words;
  int                  pkts_done;
  int                  last_progress;

  int                  pk_port       [   MAX_PKTS];
  int                  pk_vc         [   MAX_PKTS];
  int                  pk_len        [   MAX_PKTS];
  route_mode_e         pk_mode       [   MAX_PKTS];
  logic        [P-1:0] pk_ports      [   MAX_PKTS];
  logic        [P-1:0] pk_del        [   MAX_PKTS];
  int                  pk_gar        [   MAX_PKTS];
  bit                  pk_bad        [   MAX_PKTS];
  logic        [P-1:0] pk_closed     [   MAX_PKTS];
  logic        [P-1:0] pk_tails      [   MAX_PKTS];
  bit                  pk_cut_spill  [   MAX_PKTS];
  int                  cfg_cut_pct;
  int                  cfg_owner_cut_pct;
  int                  cut_cycle     [          P] [V];
  int                  cov_cut;
  int                  cov_owner_cut;
  int                  cov_second_drop;
  int                  cov_eeps_queued;
  bit                  spilling      [          P] [V];
  bit                  spill_next    [          P] [V];
  int                  cov_spill;
  int                  pk_branch_done[   MAX_PKTS];
  int                  pk_got        [   MAX_PKTS] [P];

  int                  vn_of         [          P] [V];
  int                  ovc_of        [          P] [V];

  word_rec_t           vcq           [          P] [V] [$];
  int                  arrived       [          P] [V];
  int                  vc_pkts       [          P] [V] [$];
  int                  head_pops     [          P] [V];
  int                  lk_ord        [          P] [V];
  int                  lk_state      [          P] [V];
  int                  free_addr     [          P] [$];
  bit          [P-1:0] wmask         [int];

  read_rec_t           prev_rd       [          P];
  word_rec_t           popped        [          $];

  int                  ov_open       [          P] [V];
  int                  ov_next       [          P] [V];
  int                  ov_cap        [          P] [V];
  int                  ov_occ        [          P] [V];
  int                  ov_announce   [          P] [V];
  int                  ov_drain      [          P] [V];
  bit                  ov_stall      [          P] [V];
  bit                  second_owed   [          P] [V];
  // Packets the owed EEPs of an output VC end, oldest first, -1 for none
  int                  eep_owed      [          P] [V] [$];
  // A close that met a second word owed, resolved once the grant of the
  // cycle before the close is seen: the new owner it cut, or -1
  int                  second_close  [          P] [V];
  int                  second_cycle  [          P] [V];
  int                  cov_eep;

  int                  lk_stage_valid[NUM_LOOKUPS];
  int                  lk_stage_port [NUM_LOOKUPS];
  int                  lk_stage_vc   [NUM_LOOKUPS];
  int                  lk_stage_pkt  [NUM_LOOKUPS];
  int                  lk_rotate;
  int                  next_commit;

  int                  cov_rsv;
  int                  cov_handover;
  int                  cov_cancel;
  int                  cov_partial;
  int                  cov_second;
  bit                  shared_prev   [          P] [V];
  int                  words_out     [          P];
  int                  measure_start;
  int                  measure_end;
  int                  in_words      [          P];

  function automatic void fail(string msg);
    $display("FAIL at cycle %0d: %s", cycle, msg);
    $fatal(1, msg);
  endfunction

  // ==========================================================================
  // Packet generation
  // ==========================================================================
  function automatic logic [P-1:0] random_set(int count);
    logic [P-1:0] set;
    set = '0;
    while ($countones(set) < count) set[rnd(P)] = 1'b1;
    return set;
  endfunction

  function automatic void new_packet(int p, int v);
    int id;
    int len;
    int roll;
    id = num_pkts++;
    len = cfg_len_min + rnd(cfg_len_max - cfg_len_min + 1);
    pk_port[id] = p;
    pk_vc[id] = v;
    pk_len[id] = len;
    pk_gar[id] = -1;
    pk_bad[id] = chance(cfg_bad_pct);
    pk_branch_done[id] = 0;
    pk_closed[id] = '0;
    pk_tails[id] = '0;
    pk_cut_spill[id] = 1'b0;
    for (int q = 0; q < P; q++) pk_got[id][q] = 0;

    unique case (cfg_pattern)
      1: begin
        pk_mode[id] = MODE_SINGLE;
        pk_ports[id] = '0;
        pk_ports[id][(p+1)%P] = 1'b1;
      end
      2: begin
        pk_mode[id] = MODE_SINGLE;
        pk_ports[id] = '0;
        pk_ports[id][(2*p+(vc_pkts[p][v].size()%2))%P] = 1'b1;
      end
      default: begin
        roll = rnd(100);
        if (roll < cfg_single_pct) begin
          pk_mode[id]  = MODE_SINGLE;
          pk_ports[id] = random_set(1);
        end else if (roll < cfg_single_pct + cfg_mcast_pct) begin
          pk_mode[id]  = MODE_MCAST;
          pk_ports[id] = random_set(2 + rnd(3));
        end else begin
          pk_mode[id]  = MODE_GAR;
          pk_ports[id] = random_set(2 + rnd(2));
        end
      end
    endcase
    for (int q = 0; q < P; q++) pk_del[id][q] = chance(cfg_del_pct);

    for (int k = 0; k < len; k++) begin
      word_rec_t w;
      w.wid   = num_words++;
      w.pkt   = id;
      w.idx   = k;
      w.addr  = free_addr[p].pop_front();
      w.head  = k == 0;
      w.tail  = k == len - 1;
      // A one-word packet has its end marker past byte 0 by definition
      w.past0 = w.tail && (w.head || chance(70));
      vcq[p][v].push_back(w);
    end
    vc_pkts[p][v].push_back(id);
  endfunction

  function automatic void generate_and_arrive();
    for (int p = 0; p < P; p++) begin
      int cands[$];
      for (int v = 0; v < V; v++) begin
        bit active;
        active = cfg_pattern == 0 || (p < cfg_active_ports && v == p % V);
        if (active && num_pkts < cfg_pkts && arrived[p][v] == vcq[p][v].size() &&
            vcq[p][v].size() < VC_BACKLOG && free_addr[p].size() >= cfg_len_max) begin
          new_packet(p, v);
        end
        if (arrived[p][v] < vcq[p][v].size()) cands.push_back(v);
      end
      // One word per port and cycle, as the receive side delivers
      if (cands.size() > 0 && chance(cfg_arrive_pct)) begin
        int v;
        v = cands[rnd(cands.size())];
        arrived[p][v]++;
        in_words[p]++;
      end
    end
  endfunction

  // ==========================================================================
  // Output slots
  // ==========================================================================
  function automatic logic [P-1:0] required_branches(int id);
    logic [P-1:0] set;
    set = pk_ports[id];
    if (pk_mode[id] == MODE_GAR) begin
      set = '0;
      if (pk_gar[id] >= 0) set[pk_gar[id]] = 1'b1;
    end
    return set;
  endfunction

  function automatic void add_output_word(int q, int w);
    ov_occ[q][w]++;
    words_out[q]++;
    if (ov_occ[q][w] > ov_cap[q][w]) begin
      fail($sformatf("output VC (%0d,%0d) sent a word without credit", q, w));
    end
  endfunction

  function automatic void check_grants();
    int refs[P];
    for (int i = 0; i < P; i++) refs[i] = 0;

    for (int q = 0; q < P; q++) begin
      out_grant_t g;
      g = grant[q];
      if (!g.valid) continue;
      if (g.kind == SLOT_SECOND) begin
        if (!second_owed[q][g.out_vc]) begin
          fail($sformatf("port %0d: second slot on VC %0d that owes none", q, g.out_vc));
        end
        second_owed[q][g.out_vc] = 1'b0;
        add_output_word(q, int'(g.out_vc));
        continue;
      end
      if (g.kind == SLOT_EEP) begin
        int id;
        if (eep_owed[q][g.out_vc].size() == 0) begin
          fail($sformatf("port %0d: EEP on a VC that owes none", q));
        end
        if (second_owed[q][g.out_vc]) fail($sformatf("port %0d: EEP ahead of a second word", q));
        id = eep_owed[q][g.out_vc].pop_front();
        if (id >= 0) begin
          pk_branch_done[id]++;
          if (pk_branch_done[id] == $countones(required_branches(id))) pkts_done++;
          if (ov_open[q][g.out_vc] == id) ov_open[q][g.out_vc] = -1;
        end
        add_output_word(q, int'(g.out_vc));
        cov_eep++;
        continue;
      end
      if (g.kind != SLOT_WORD) fail($sformatf("port %0d: unexpected slot kind %0d", q, g.kind));

      begin
        int        i;
        int        w;
        int        id;
        word_rec_t wd;
        bit        in_flight;
        i = int'(g.in_port);
        w = int'(g.out_vc);
        if (!prev_rd[i].valid || prev_rd[i].vc != int'(g.in_vc)) begin
          fail($sformatf("port %0d granted input %0d VC %0d that read nothing", q, i, g.in_vc));
        end
        refs[i]++;
        wd = prev_rd[i].word;
        id = wd.pkt;

        // Branch and output VC of the packet, after any EEP it owes
        // A word granted in the cycle the close arrives still goes, ahead of
        // the EEP
        in_flight = pk_closed[id][q] && cycle <= cut_cycle[q][w] + 1;
        if (pk_closed[id][q] && !in_flight) begin
          fail($sformatf("packet %0d sent to its closed branch %0d", id, q));
        end
        if (pk_bad[id]) begin
          fail($sformatf("word %0d of spilled packet %0d from (%0d,%0d) sent to %0d", wd.idx, id, i,
                         g.in_vc, q));
        end
        if (eep_owed[q][w].size() != 0 && !in_flight) begin
          fail($sformatf("output VC (%0d,%0d) sent a word before its EEP", q, w));
        end
        if (second_owed[q][w]) begin
          fail($sformatf("output VC (%0d,%0d) sent a word before its second word", q, w));
        end
        if (pk_mode[id] == MODE_GAR) begin
          if (!pk_ports[id][q]) fail("group adaptive packet sent to a port outside its group");
          if (pk_gar[id] < 0) pk_gar[id] = q;
          else if (pk_gar[id] != q) fail("group adaptive packet split over two ports");
        end else if (!pk_ports[id][q]) begin
          fail($sformatf("packet %0d sent to port %0d outside its route", id, q));
        end
        if (w != ovc_of[q][vn_of[pk_port[id]][pk_vc[id]]]) fail("word sent on the wrong output VC");
        if (g.del != pk_del[id][q]) fail("header deletion flag differs from the route");
        if (g.head != wd.head || g.tail != wd.tail || g.tail_past0 != wd.past0) begin
          fail("grant flags differ from the word");
        end

        // Exactly once per branch
        if (wmask.exists(wd.wid) && wmask[wd.wid][q]) begin
          fail($sformatf("word %0d of packet %0d sent twice to port %0d", wd.idx, id, q));
        end
        if (!wmask.exists(wd.wid)) wmask[wd.wid] = '0;
        wmask[wd.wid][q] = 1'b1;

        // In order and without interleaving on the output VC
        if (ov_open[q][w] < 0) begin
          if (wd.idx != 0) fail($sformatf("output VC (%0d,%0d) starts inside a packet", q, w));
          ov_open[q][w] = id;
          ov_next[q][w] = 0;
        end
        if (ov_open[q][w] != id) begin
          fail($sformatf(
               "output VC (%0d,%0d) interleaves packets %0d and %0d", q, w, ov_open[q][w], id));
        end
        if (ov_next[q][w] != wd.idx) begin
          fail(
              $sformatf(
              "output VC (%0d,%0d) word %0d out of order, expected %0d", q, w, wd.idx, ov_next[q][w]
              ));
        end
        ov_next[q][w]++;
        pk_got[id][q]++;

        // Output words by the charging rule
        if (!(g.del && wd.head && !wd.tail)) add_output_word(q, w);
        // The close of a deleted tail's branch discards the bytes of its
        // second word, and the EEP ends the packet instead
        if (g.del && !wd.head && wd.tail && wd.past0 && !in_flight) second_owed[q][w] = 1'b1;

        if (wd.tail) begin
          // A tail in flight ends its branch, and the EEP of the close ends
          // no packet
          if (in_flight) begin
            foreach (eep_owed[q][w][k]) if (eep_owed[q][w][k] == id) eep_owed[q][w][k] = -1;
          end
          pk_tails[id][q] = 1'b1;
          ov_open[q][w] = -1;
          if (pk_got[id][q] != pk_len[id]) fail("tail delivered before the whole packet");
          pk_branch_done[id]++;
          if (pk_branch_done[id] == $countones(required_branches(id))) pkts_done++;
        end
        last_progress = cycle;
      end
    end

    // The second word went ahead of its close, or the close dropped it and
    // ends its packet with an EEP
    for (int q = 0; q < P; q++) begin
      for (int w = 0; w < V; w++) begin
        if (second_close[q][w] == -2 || cycle != second_cycle[q][w] + 1) continue;
        if (second_owed[q][w]) begin
          second_owed[q][w] = 1'b0;
          eep_owed[q][w].push_back(-1);
          cov_second_drop++;
          if (second_close[q][w] >= 0) eep_owed[q][w].push_back(second_close[q][w]);
        end else begin
          eep_owed[q][w].push_back(second_close[q][w]);
        end
        second_close[q][w] = -2;
      end
    end

    for (int i = 0; i < P; i++) begin
      // A word whose last owed branches were closed is freed without output
      if (prev_rd[i].valid && refs[i] == 0 &&
          !(prev_rd[i].last && pk_closed[prev_rd[i].word.pkt] != '0)) begin
        fail($sformatf("input %0d read a word that no output was granted", i));
      end
    end

    // A freed word must have reached every branch
    foreach (popped[k]) begin
      logic [P-1:0] need;
      // Branches closed in mid-packet may or may not have the word
      need = required_branches(popped[k].pkt) & ~pk_closed[popped[k].pkt];
      if (!wmask.exists(popped[k].wid) ||
          (wmask[popped[k].wid] & ~pk_closed[popped[k].pkt]) != need) begin
        fail($sformatf(
             "word %0d of packet %0d freed before reaching every branch",
             popped[k].idx,
             popped[k].pkt
             ));
      end
      wmask.delete(popped[k].wid);
    end
    popped.delete();
  endfunction

  // ==========================================================================
  // Buffer reads
  // ==========================================================================
  function automatic void process_reads();
    for (int i = 0; i < P; i++) begin
      prev_rd[i].valid = 1'b0;
      if (!rd[i].valid) continue;
      begin
        int        v;
        word_rec_t wd;
        v = int'(rd[i].vc);
        if (arrived[i][v] == 0) fail($sformatf("input %0d VC %0d read with an empty window", i, v));
        wd = vcq[i][v][0];
        if (int'(rd[i].addr) != wd.addr) fail("read address is not the oldest word of the VC");
        if (veto[i][wd.addr%2]) fail($sformatf("input %0d read from a vetoed bank", i));
        prev_rd[i].valid = 1'b1;
        prev_rd[i].vc    = v;
        prev_rd[i].last  = rd[i].last;
        prev_rd[i].word  = wd;
        if (rd[i].last) begin
          void'(vcq[i][v].pop_front());
          arrived[i][v]--;
          free_addr[i].push_back(wd.addr);
          if (wd.head) head_pops[i][v]++;
          popped.push_back(wd);
        end
      end
    end

    // The buffer spills one word per port and cycle from the oldest word of
    // a spilling VC up to its tail, never from the VC read in that cycle
    for (int i = 0; i < P; i++) begin
      for (int v = 0; v < V; v++) begin
        word_rec_t wd;
        if (!spilling[i][v] || arrived[i][v] == 0 || (rd[i].valid && int'(rd[i].vc) == v)) continue;
        wd = vcq[i][v].pop_front();
        arrived[i][v]--;
        free_addr[i].push_back(wd.addr);
        if (!pk_bad[wd.pkt] && !pk_cut_spill[wd.pkt]) begin
          fail($sformatf("input %0d VC %0d spilled word %0d of routed packet %0d", i, v, wd.idx,
                         wd.pkt));
        end
        if (wd.head) head_pops[i][v]++;
        // A spilled word of a cut packet must have reached its other branches
        if (pk_cut_spill[wd.pkt]) popped.push_back(wd);
        if (wd.tail) begin
          spilling[i][v]   = spill_next[i][v];
          spill_next[i][v] = 1'b0;
          // A cut packet is counted done by its branches
          if (pk_bad[wd.pkt]) pkts_done++;
          last_progress = cycle;
        end
        cov_spill++;
        break;
      end
    end
  endfunction

  // ==========================================================================
  // Lookups
  // ==========================================================================
  // The lookup of a packet is asked for once the head of the packet before it
  // has left, so that the connection allocator holds at most one result per
  // VC besides the current connection
  task automatic process_lookups();
    for (int p = 0; p < P; p++) begin
      for (int v = 0; v < V; v++) begin
        if (spill[p][v]) begin
          int cur;
          cur = arrived[p][v] > 0 ? vcq[p][v][0].pkt : -1;
          // A cut packet whose other branches all have their tail spills the
          // words still buffered for its closed branches
          if (cur >= 0 && !spilling[p][v] && pk_closed[cur] != '0 && !pk_cut_spill[cur] &&
              (required_branches(cur) & ~pk_closed[cur] & ~pk_tails[cur]) == '0) begin
            pk_cut_spill[cur] = 1'b1;
            spilling[p][v] = 1'b1;
          end else begin
            // A request during a spill names the packet after the one spilled
            if (spill_next[p][v] || lk_state[p][v] != 2 || !pk_bad[vc_pkts[p][v][lk_ord[p][v]]])
            begin
              fail($sformatf("unexpected spill on input %0d VC %0d", p, v));
            end
            if (spilling[p][v]) spill_next[p][v] = 1'b1;
            else spilling[p][v] = 1'b1;
          end
        end
        if (relookup[p][v]) begin
          if (lk_state[p][v] != 2) fail("lookup repeated for a VC without a held result");
          lk_state[p][v] = 0;
        end
        if (lk_state[p][v] == 2 && head_pops[p][v] > lk_ord[p][v]) begin
          lk_ord[p][v]++;
          lk_state[p][v] = 0;
        end
      end
    end

    for (int k = 0; k < NUM_LOOKUPS; k++) begin
      lookup_res_t r;
      r = '0;
      if (lk_stage_valid[k] != 0) begin
        int id;
        id           = lk_stage_pkt[k];
        r.valid      = 1'b1;
        r.in_port    = PORT_W'(lk_stage_port[k]);
        r.in_vc      = VC_W'(lk_stage_vc[k]);
        r.vn         = VN_W'(vn_of[lk_stage_port[k]][lk_stage_vc[k]]);
        r.mode       = pk_mode[id];
        r.ports      = pk_ports[id];
        r.del_mask   = pk_del[id];
        r.err        = pk_bad[id] ? LKERR_BAD_PATH : LKERR_NONE;
        r.commit_tag = commit_cnt;
        for (int q = 0; q < P; q++) begin
          r.out_vc[q] = VC_W'(ovc_of[q][vn_of[lk_stage_port[k]][lk_stage_vc[k]]]);
        end
        lk_state[lk_stage_port[k]][lk_stage_vc[k]] = 2;
      end
      hdr_conn_result[k] <= r;
      lk_stage_valid[k] = 0;
    end

    begin
      int issued;
      issued = 0;
      for (int n = 0; n < P * V && issued < NUM_LOOKUPS; n++) begin
        int p;
        int v;
        int ord;
        p   = ((lk_rotate + n) % (P * V)) / V;
        v   = (lk_rotate + n) % V;
        ord = lk_ord[p][v];
        if (lk_state[p][v] == 0 && ord < vc_pkts[p][v].size() && head_pops[p][v] >= ord) begin
          int first;
          // Oldest words that are still buffered belong to packet ord or
          // later, so find the head of packet ord among them
          first = -1;
          for (int k = 0; k < arrived[p][v]; k++) begin
            if (vcq[p][v][k].pkt == vc_pkts[p][v][ord] && vcq[p][v][k].head) first = k;
          end
          if (first >= 0) begin
            lk_stage_valid[issued] = 1;
            lk_stage_port[issued]  = p;
            lk_stage_vc[issued]    = v;
            lk_stage_pkt[issued]   = vc_pkts[p][v][ord];
            lk_state[p][v]         = 1;
            issued++;
          end
        end
      end
      lk_rotate = (lk_rotate + 1 + rnd(7)) % (P * V);
    end
  endtask

  // ==========================================================================
  // Codec credits
  // ==========================================================================
  task automatic process_credits();
    logic [P-1:0][V-1:0] codec_pulse;
    logic [P-1:0][V-1:0] txp_pulse;
    codec_pulse = '0;
    txp_pulse   = '0;
    for (int q = 0; q < P; q++) begin
      for (int w = 0; w < V; w++) begin
        if (ov_stall[q][w]) begin
          if (chance(5)) ov_stall[q][w] = 1'b0;
        end else if (chance(cfg_stall_pct)) begin
          ov_stall[q][w] = 1'b1;
        end

        if (ov_announce[q][w] > 0) begin
          ov_announce[q][w]--;
          codec_pulse[q][w] = 1'b1;
        end
        // Returned credits come from the codec or from the egress side
        if (ov_occ[q][w] > 0 && !ov_stall[q][w] && chance(ov_drain[q][w])) begin
          ov_occ[q][w]--;
          if (codec_pulse[q][w] || chance(30)) txp_pulse[q][w] = 1'b1;
          else codec_pulse[q][w] = 1'b1;
        end
      end
    end
    codec_credit <= codec_pulse;
    txp_credit   <= txp_pulse;
  endtask

  // ==========================================================================
  // Windows, vetoes and commits
  // ==========================================================================
  task automatic drive_inputs();
    win_entry_t [P-1:0][V-1:0] w0;
    win_entry_t [P-1:0][V-1:0] w1;
    logic [P-1:0][NUM_BANKS-1:0] vt;
    w0 = '0;
    w1 = '0;
    for (int p = 0; p < P; p++) begin
      for (int v = 0; v < V; v++) begin
        for (int k = 0; k < 2 && k < arrived[p][v]; k++) begin
          win_entry_t e;
          e.valid           = 1'b1;
          e.desc.addr       = BUF_ADDR_W'(vcq[p][v][k].addr);
          e.desc.head       = vcq[p][v][k].head;
          e.desc.addr_byte  = 8'(32 + vcq[p][v][k].pkt % 200);
          e.desc.tail       = vcq[p][v][k].tail;
          e.desc.tail_past0 = vcq[p][v][k].past0;
          if (k == 0) w0[p][v] = e;
          else w1[p][v] = e;
        end
      end
      for (int b = 0; b < NUM_BANKS; b++) vt[p][b] = chance(cfg_veto_pct);
    end
    win0 <= w0;
    win1 <= w1;
    veto <= vt;

    if (cfg_commit_gap > 0 && cycle >= next_commit) begin
      commit_cnt <= commit_cnt + 1'b1;
      next_commit = cycle + 1 + rnd(cfg_commit_gap);
    end
  endtask

  // ==========================================================================
  // Coverage of the cases the phases are meant to reach
  // ==========================================================================
  function automatic void count_coverage();
    for (int p = 0; p < P; p++) begin
      cov_rsv += $countones(u_conn.rsv_award[p]);
      if (rd[p].valid && !rd[p].last) cov_partial++;
      if (grant[p].valid && grant[p].kind == SLOT_SECOND) cov_second++;
      if (u_xsch.iter1_q[p].valid) begin
        cov_cancel += $countones(u_xsch.iter1_q[p].outs & ~u_xsch.final_outs[p]);
      end
      for (int w = 0; w < V; w++) begin
        if (u_conn.owner_q[p][w].shared && !shared_prev[p][w]) cov_handover++;
        shared_prev[p][w] = u_conn.owner_q[p][w].shared;
      end
    end
  endfunction

  // ==========================================================================
  // State dump on a hang
  // ==========================================================================
  function automatic void dump_state();
    for (int p = 0; p < P; p++) begin
      for (int v = 0; v < V; v++) begin
        if (conn[p][v].valid || u_conn.req_q[p][v].valid) begin
          $display("in (%0d,%0d) conn %0d br %b ovc %h  req %0d granted %0d ports %b ovc %h", p, v,
                   conn[p][v].valid, conn[p][v].branches, conn[p][v].out_vc,
                   u_conn.req_q[p][v].valid, u_conn.req_q[p][v].granted, u_conn.req_q[p][v].ports,
                   u_conn.req_q[p][v].out_vc);
        end
        if (vcq[p][v].size() == 0) continue;
        $display(
            "in (%0d,%0d) words %0d arrived %0d pkt %0d idx %0d lk ord %0d state %0d heads %0d", p,
            v, vcq[p][v].size(), arrived[p][v], vcq[p][v][0].pkt, vcq[p][v][0].idx, lk_ord[p][v],
            lk_state[p][v], head_pops[p][v]);
        $display(
            "   mode %0d ports %b  conn %0d br %b  next %0d br %b  req %0d granted %0d  served %b",
            pk_mode[vcq[p][v][0].pkt], pk_ports[vcq[p][v][0].pkt], conn[p][v].valid,
            conn[p][v].branches, conn_next[p][v].valid, conn_next[p][v].branches,
            u_conn.req_q[p][v].valid, u_conn.req_q[p][v].granted, u_xsch.served_q[p][v]);
      end
    end
    for (int q = 0; q < P; q++) begin
      for (int w = 0; w < V; w++) begin
        if (u_conn.owner_q[q][w].valid || ov_open[q][w] >= 0) begin
          $display(
              "out (%0d,%0d) owner %0d port %0d fresh %0d shared %0d open pkt %0d occ %0d/%0d stall %0d",
              q, w, u_conn.owner_q[q][w].valid, u_conn.owner_q[q][w].port,
              u_conn.owner_q[q][w].fresh, u_conn.owner_q[q][w].shared, ov_open[q][w], ov_occ[q][w],
              ov_cap[q][w], ov_stall[q][w]);
          if (ov_open[q][w] >= 0) begin
            int id;
            id = ov_open[q][w];
            $display("   pkt %0d from (%0d,%0d) mode %0d ports %b len %0d got %0d next %0d", id,
                     pk_port[id], pk_vc[id], pk_mode[id], pk_ports[id], pk_len[id], pk_got[id][q],
                     ov_next[q][w]);
          end
        end
      end
    end
  endfunction

  // ==========================================================================
  // Closes of idle output VCs
  // ==========================================================================
  // A close owes an EEP on the output VC, which must leave with a credit
  // before any word of the next owner
  task automatic drive_closes();
    close_branch_t [P-1:0] c;
    c = '0;
    if (pkts_done < cfg_pkts && chance(cfg_close_pct)) begin
      int q;
      int w;
      q = rnd(P);
      w = rnd(V);
      if (!u_conn.owner_q[q][w].valid && !u_conn.u_ovc.owner_d[q][w].valid && ov_open[q][w] < 0 &&
          eep_owed[q][w].size() == 0 && !second_owed[q][w]) begin
        c[q].valid = 1'b1;
        c[q].out_vc = VC_W'(w);
        eep_owed[q][w].push_back(-1);
      end
    end

    // A branch of a multicast closed in mid-packet ends with the EEP, and
    // the packet goes on on its other branches
    if (c == '0 && pkts_done < cfg_pkts && chance(cfg_cut_pct)) begin
      int q;
      int w;
      int id;
      q  = rnd(P);
      w  = rnd(V);
      id = ov_open[q][w];
      if (id >= 0 && pk_mode[id] == MODE_MCAST && eep_owed[q][w].size() == 0 &&
          (pk_ports[id] & ~pk_closed[id] & ~pk_tails[id] & ~(P'(1) << q)) != '0) begin
        c[q].valid      = 1'b1;
        c[q].out_vc     = VC_W'(w);
        eep_owed[q][w].push_back(id);
        pk_closed[id][q] = 1'b1;
        cut_cycle[q][w]  = cycle;
        cov_cut++;
      end
    end

    // An output VC that still owes an EEP or a second word is closed again,
    // cutting the new owner whose connection names it in the cycle the close
    // arrives. A second word still owed then is dropped and its packet ends
    // with an EEP.
    if (c == '0 && pkts_done < cfg_pkts && chance(cfg_owner_cut_pct)) begin
      int first;
      first = rnd(P * V);
      for (int n = 0; n < P * V && c == '0; n++) begin
        int q;
        int w;
        int owner;
        int in_port;
        int in_vc;
        q = ((first + n) % (P * V)) / V;
        w = (first + n) % V;
        if (ov_open[q][w] >= 0 || second_close[q][w] != -2 || eep_owed[q][w].size() >= 3 ||
            (eep_owed[q][w].size() == 0 && !second_owed[q][w])) begin
          continue;
        end
        owner = -2;
        for (int i = 0; i < P; i++) begin
          for (int v = 0; v < V; v++) begin
            if (u_conn.cur_d[i][v].valid && u_conn.cur_d[i][v].branches[q] &&
                int'(u_conn.cur_d[i][v].out_vc[q]) == w) begin
              owner   = -1;
              in_port = i;
              in_vc   = v;
            end
          end
        end
        // The new owner is a multicast not yet started on this branch, with
        // another branch left to finish it
        if (owner == -1 && arrived[in_port][in_vc] > 0 && !spilling[in_port][in_vc] &&
            vcq[in_port][in_vc][0].head) begin
          int id;
          id = vcq[in_port][in_vc][0].pkt;
          if (pk_mode[id] == MODE_MCAST && pk_ports[id][q] && !pk_closed[id][q] &&
              (pk_ports[id] & ~pk_closed[id] & ~pk_tails[id] & ~(P'(1) << q)) != '0) begin
            owner = id;
          end
        end
        if (owner == -1) continue;
        if (owner == -2 && (!second_owed[q][w] || u_conn.owner_q[q][w].valid ||
                            u_conn.u_ovc.owner_d[q][w].valid)) begin
          continue;
        end

        c[q].valid  = 1'b1;
        c[q].out_vc = VC_W'(w);
        if (eep_owed[q][w].size() > 0) cov_eeps_queued++;
        if (owner >= 0) begin
          pk_closed[owner][q] = 1'b1;
          cut_cycle[q][w]     = cycle;
          cov_owner_cut++;
        end
        if (second_owed[q][w]) begin
          second_close[q][w] = owner >= 0 ? owner : -1;
          second_cycle[q][w] = cycle;
        end else begin
          eep_owed[q][w].push_back(owner);
        end
      end
    end
    close <= c;
  endtask

  // ==========================================================================
  // Main loop
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n || !tb_active) begin
      hdr_conn_result <= '0;
      commit_cnt      <= '0;
      mcast_wait      <= MCAST_WAIT_W'(12);
      win0            <= '0;
      win1            <= '0;
      veto            <= '0;
      codec_credit    <= '0;
      txp_credit      <= '0;
      close           <= '0;
    end else begin
      cycle++;
      count_coverage();
      check_grants();
      process_reads();
      process_lookups();
      process_credits();
      generate_and_arrive();
      drive_inputs();
      drive_closes();
      if (cycle == measure_start) begin
        for (int q = 0; q < P; q++) begin
          words_out[q] = 0;
          in_words[q]  = 0;
        end
      end
      if (cycle - last_progress > WATCHDOG) begin
        dump_state();
        fail($sformatf(
             "no progress for %0d cycles, %0d of %0d packets done", WATCHDOG, pkts_done, num_pkts));
      end
    end
  end

  // ==========================================================================
  // Phases
  // ==========================================================================
  // The main loop may run at the same edge as this task, so it is stopped
  // before any state is cleared
  task automatic reset_phase();
    tb_active = 1'b0;
    rst_n <= 1'b0;

    cycle         = 0;
    num_pkts      = 0;
    num_words     = 0;
    pkts_done     = 0;
    last_progress = 0;
    lk_rotate     = 0;
    next_commit   = 50;
    wmask.delete();
    popped.delete();
    cov_rsv      = 0;
    cov_handover = 0;
    cov_cancel   = 0;
    cov_partial  = 0;
    cov_second   = 0;
    cov_eep      = 0;
    cov_spill    = 0;
    cov_cut      = 0;
    cov_owner_cut   = 0;
    cov_second_drop = 0;
    cov_eeps_queued = 0;
    for (int k = 0; k < NUM_LOOKUPS; k++) lk_stage_valid[k] = 0;
    for (int p = 0; p < P; p++) begin
      int perm[V];
      for (int v = 0; v < V; v++) perm[v] = v;
      for (int v = V - 1; v > 0; v--) begin
        int k;
        int t;
        k = rnd(v + 1);
        t = perm[v];
        perm[v] = perm[k];
        perm[k] = t;
      end
      vn_inv[p] = '0;
      for (int v = 0; v < V; v++) begin
        vn_of[p][v]        = perm[v];
        ovc_of[p][perm[v]] = v;
        vn_inv[p][perm[v]].valid  = 1'b1;
        vn_inv[p][perm[v]].vc     = VC_W'(v);
        vn_inv[p][perm[v]].parity = ^{1'b1, VC_W'(v)};
        vcq[p][v].delete();
        vc_pkts[p][v].delete();
        arrived[p][v]     = 0;
        head_pops[p][v]   = 0;
        lk_ord[p][v]      = 0;
        lk_state[p][v]    = 0;
        ov_open[p][v]     = -1;
        ov_next[p][v]     = 0;
        ov_cap[p][v]      = cfg_cap_min + rnd(cfg_cap_max - cfg_cap_min + 1);
        ov_occ[p][v]      = 0;
        ov_announce[p][v] = ov_cap[p][v];
        ov_drain[p][v]    = cfg_drain_min + rnd(101 - cfg_drain_min);
        ov_stall[p][v]    = 1'b0;
      end
      free_addr[p].delete();
      for (int a = 0; a < BUF_WORDS; a++) free_addr[p].push_back(a);
      for (int a = BUF_WORDS - 1; a > 0; a--) begin
        int k;
        int t;
        k = rnd(a + 1);
        t = free_addr[p][a];
        free_addr[p][a] = free_addr[p][k];
        free_addr[p][k] = t;
      end
      prev_rd[p].valid = 1'b0;
      for (int v = 0; v < V; v++) spilling[p][v] = 1'b0;
      for (int v = 0; v < V; v++) spill_next[p][v] = 1'b0;
      for (int w = 0; w < V; w++) eep_owed[p][w].delete();
      for (int w = 0; w < V; w++) second_close[p][w] = -2;
      for (int w = 0; w < V; w++) second_owed[p][w] = 1'b0;
      for (int w = 0; w < V; w++) shared_prev[p][w] = 1'b0;
      words_out[p]  = 0;
      in_words[p]   = 0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    tb_active = 1'b1;
  endtask

  task automatic run_phase();
    reset_phase();
    while (pkts_done < cfg_pkts) begin
      @(posedge clk);
      if (cycle > PHASE_LIMIT) fail($sformatf("phase %s did not finish", phase_name));
    end
    // Owed EEPs wait for returned credits, which stalls can hold back
    repeat (400) @(posedge clk);
    for (int p = 0; p < P; p++) begin
      for (int v = 0; v < V; v++) begin
        if (vcq[p][v].size() != 0) fail("words left in the buffer after the phase");
        if (conn[p][v].valid || conn_next[p][v].valid) fail("connection left open after the phase");
        if (ov_open[p][v] >= 0) fail("output VC left inside a packet after the phase");
        if (eep_owed[p][v].size() != 0) fail("owed EEP never sent");
        if (second_owed[p][v]) fail("second word of a deleted tail never sent");
      end
    end
    $display("phase %-10s %6d packets %7d words in %7d cycles", phase_name, num_pkts, num_words,
             cycle);
    $display("    reservations %0d, handovers %0d, cancelled grants %0d, partial reads %0d, %s %0d",
             cov_rsv, cov_handover, cov_cancel, cov_partial, "second slots", cov_second);
    $display("    owed EEPs sent %0d, words spilled %0d, branches cut %0d", cov_eep, cov_spill,
             cov_cut);
    $display("    new owners cut %0d, second words dropped %0d, closes behind an owed EEP %0d",
             cov_owner_cut, cov_second_drop, cov_eeps_queued);
  endtask

  // Output words per cycle over the measurement window, worst port
  function automatic real rate_of(int first, int count, bit outputs);
    real worst;
    worst = 10.0;
    for (int q = first; q < first + count; q++) begin
      real r;
      r = real'(outputs ? words_out[q] : in_words[q]) / real'(measure_end - measure_start);
      if (r < worst) worst = r;
    end
    return worst;
  endfunction

  task automatic run_rate(string name, int pattern, int len_min, int len_max, int ports,
                          real floor);
    real rate;
    phase_name       = name;
    cfg_pattern      = pattern;
    cfg_active_ports = ports;
    cfg_pkts         = MAX_PKTS;
    cfg_len_min      = len_min;
    cfg_len_max      = len_max;
    cfg_del_pct      = 0;
    cfg_arrive_pct   = 100;
    cfg_cap_min      = 16;
    cfg_cap_max      = 16;
    cfg_drain_min    = 100;
    cfg_stall_pct    = 0;
    cfg_veto_pct     = 0;
    cfg_commit_gap   = 0;
    cfg_close_pct    = 0;
    cfg_bad_pct      = 0;
    cfg_cut_pct      = 0;
    cfg_owner_cut_pct = 0;
    measure_start    = 500;
    measure_end      = 2500;
    reset_phase();
    while (cycle < measure_end) @(posedge clk);
    rate = pattern == 1 ? rate_of(0, P, 1'b1) : rate_of(0, ports, 1'b0);
    $display("phase %-10s packets of %0d to %0d words: %0.3f words per cycle", name, len_min,
             len_max, rate);
    if (floor > 0.0 && rate < floor)
      fail($sformatf("phase %s below %0.2f words per cycle", name, floor));
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = seed * 32'h9E37_79B9 + 32'h1234_5679;
    if (rng_state == 0) rng_state = 1;
    $display("tb_xsch seed %0d", seed);

    // Mixed traffic under contention
    phase_name     = "mixed";
    cfg_pattern    = 0;
    cfg_pkts       = 3000;
    cfg_single_pct = 55;
    cfg_mcast_pct  = 30;
    cfg_del_pct    = 30;
    cfg_len_min    = 1;
    cfg_len_max    = 8;
    cfg_arrive_pct = 80;
    // One credit per output VC is enough, also for a deleted tail past byte 0
    cfg_cap_min    = 1;
    cfg_cap_max    = 6;
    cfg_drain_min  = 20;
    cfg_stall_pct  = 1;
    cfg_veto_pct   = 10;
    cfg_commit_gap = 400;
    cfg_close_pct  = 2;
    cfg_bad_pct    = 0;
    cfg_cut_pct    = 0;
    cfg_owner_cut_pct = 0;
    run_phase();

    // Unicast only, heavy deletion, scarce credit
    phase_name     = "unicast";
    cfg_pkts       = 2000;
    cfg_single_pct = 100;
    cfg_mcast_pct  = 0;
    cfg_del_pct    = 60;
    cfg_cap_min    = 1;
    cfg_cap_max    = 3;
    cfg_veto_pct   = 5;
    run_phase();

    // Multicast only, overlapping sets
    phase_name     = "multicast";
    cfg_pkts       = 1500;
    cfg_single_pct = 0;
    cfg_mcast_pct  = 100;
    cfg_del_pct    = 30;
    cfg_cap_min    = 1;
    cfg_cap_max    = 6;
    run_phase();

    // Multicast branches closed in mid-packet by a sink timeout
    phase_name     = "cut";
    cfg_pkts       = 1500;
    cfg_cut_pct    = 5;
    run_phase();
    if (cov_cut == 0) fail("no branch was closed in mid-packet");
    cfg_cut_pct    = 0;

    // Output VCs closed again while they owe an EEP or a second word, with
    // the new owner waiting behind them
    phase_name        = "owner";
    cfg_pkts          = 1500;
    cfg_cut_pct       = 5;
    cfg_owner_cut_pct = 20;
    cfg_cap_min       = 1;
    cfg_cap_max       = 2;
    cfg_stall_pct     = 3;
    run_phase();
    if (cov_owner_cut == 0) fail("no new owner was closed behind an owed word");
    if (cov_second_drop == 0) fail("no close dropped a second word");
    if (cov_eeps_queued == 0) fail("no output VC owed two EEPs");
    cfg_cut_pct       = 0;
    cfg_owner_cut_pct = 0;
    cfg_cap_max       = 6;
    cfg_stall_pct     = 1;

    // Failed lookups of packets queued behind open ones, which the buffer
    // spills only after the open packet has left
    phase_name     = "spill";
    cfg_pkts       = 1500;
    cfg_single_pct = 60;
    cfg_mcast_pct  = 30;
    cfg_bad_pct    = 25;
    cfg_len_min    = 1;
    cfg_len_max    = 12;
    run_phase();
    if (cov_spill == 0) fail("no packet was spilled");
    cfg_bad_pct    = 0;

    // Line rate
    run_rate("permute", 1, 8, 8, P, 0.97);
    run_rate("alternate", 2, 8, 8, P / 2, 0.97);
    run_rate("short", 1, 2, 4, P, 0.0);

    $display("TEST PASSED");
    $finish;
  end

endmodule
