// ============================================================================
// tb_conn.sv : grm_conn against a behavioural allocator model
// ============================================================================

module tb_conn;
  import grm_pkg::*;
  import grm_sched_pkg::*;

  localparam int unsigned P = NUM_PORTS;
  localparam int unsigned V = NUM_VCS;
  localparam int unsigned MAX_AGE = 5000;
  localparam int unsigned WATCHDOG = 200000;

  logic                                   clk;
  // rst_n starts high, so that the first reset is a falling edge that the
  // asynchronous resets of the unit see
  logic                                   rst_n = 1'b1;

  lookup_res_t   [NUM_LOOKUPS-1:0]        result;
  logic          [COMMIT_CNT_W-1:0]       commit_cnt;
  logic          [MCAST_WAIT_W-1:0]       mcast_wait;
  logic          [P-1:0]                  port_up;
  logic          [P-1:0][V-1:0]           relookup;
  logic          [P-1:0][V-1:0]           vc_connected;
  logic          [P-1:0][V-1:0]           spill;
  logic          [P-1:0][V-1:0]           spilling;
  logic          [P-1:0][V-1:0]           cut;
  conn_t         [P-1:0][V-1:0]           conn;
  conn_t         [P-1:0][V-1:0]           conn_next;
  release_t      [P-1:0]                  release_s7;
  conn_done_t    [P-1:0]                  done_s7;
  logic          [P-1:0][V-1:0]           eep_full;
  logic          [P-1:0][V-1:0]           ovc_end;
  logic          [P-1:0]                  flush;
  sink_close_t   [P-1:0]                  close;
  src_abort_t    [P-1:0]                  abort;
  port_events_t  [P-1:0]                  events;
  vn_inv_entry_t [P-1:0][NUM_VNS-1:0]     vn_inv;

  grm_conn u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .hdr_conn_result     (result),
      .cfg_conn_commit_cnt (commit_cnt),
      .cfg_conn_mcast_wait (mcast_wait),
      .cfg_conn_vn_inv     (vn_inv),
      .port_up             (port_up),
      .conn_ibuf_relookup  (relookup),
      .conn_ibuf_connected (vc_connected),
      .conn_ibuf_spill     (spill),
      .ibuf_conn_spilling  (spilling),
      .ibuf_conn_flush     (flush),
      .conn_xsch_conn      (conn),
      .conn_xsch_next      (conn_next),
      .xsch_conn_release_s7(release_s7),
      .xsch_conn_done_s7   (done_s7),
      .xsch_conn_eep_full  (eep_full),
      .xsch_conn_ovc_end   (ovc_end),
      .tmo_conn_close      (close),
      .tmo_conn_abort      (abort),
      .conn_ibuf_cut       (cut),
      .conn_stat_events    (events)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Model state
  // ==========================================================================
  typedef struct {
    int          id;
    route_mode_e mode;
    logic [P-1:0] ports;
    logic [P-1:0] del;
    int          len;
    bit          err;
    bit          dead;
    bit          stale;
    logic [COMMIT_CNT_W-1:0] tag;
    logic [P-1:0] ports_after;
    longint      born;
    longint      looked;
  } pkt_t;

  // VN of every input VC and output VC of every VN and port
  int          vn_of      [P][V];
  int          inv        [P][V];

  pkt_t        waitq      [P][V][$];
  bit          lk_busy    [P][V];
  bit          lk_issue   [P][V];
  bit          hold       [P][V];

  int          cur_id     [P][V];
  pkt_t        cur_pkt    [P][V];
  logic [P-1:0] cur_active[P][V];
  int          remaining  [P][V][P];
  bit          cur_cut    [P][V];
  bit          cur_counted[P][V];
  bit          expect_spill[P][V];
  bit          done_sent  [P][V];

  int          next_id    [P][V];
  pkt_t        next_pkt   [P][V];
  logic [P-1:0] next_branches[P][V];
  bit          next_cut   [P][V];

  int          holder     [P][V];
  int          uses       [P][V];
  int          gar_ptr    [P][V];

  int          exp_cut    [P][V];
  int          obs_cut    [P][V];
  int          obs_spill  [P][V];
  int          exp_route  [P];
  int          obs_route  [P];

  // Loop bounds held in variables keep the simulator from unrolling the
  // model loops
  int          np;
  int          trace_p;
  int          trace_v;
  int          nv;
  bit          pkt_done   [int];
  longint      cur_time   [P][V];
  longint      next_time  [P][V];
  longint      hold_max;
  longint      mcast_wait_max;
  int          errors;
  int          next_pkt_id;
  longint      cycle;
  int          connected;
  int          spilled;
  int          handovers;
  bit          random_faults;
  int          flushed;
  int          commits;

  // Inputs as the last clock edge saw them, against which the connections
  // observed after that edge are judged
  logic [COMMIT_CNT_W-1:0] commit_edge;
  logic [P-1:0][V-1:0]     eep_edge;

  // Cycles of flush left per port, and lookups judged failed before a
  // flush, whose routing errors are counted although the flush drops them
  int          flush_left [P];
  longint      lk_cycle   [P][V];
  bit          lk_doomed  [P][V];

  // Watched VCs of the directed cases
  int          watch_p;
  int          watch_v;
  logic [P-1:0] watch_picks[$];
  longint      watch_connected;
  bit          check_handover;
  bit          watch_holds;
  longint      watch_due;
  int          fast_handovers;

  // Ends of output VC uses as the matcher sees them. A release shown now
  // was a tail committed by the matcher in the last cycle, so it marks an
  // end at once, while an abort, a close or a port down of this cycle marks
  // one for the next. An owner-word close on a marked output VC is void.
  bit           end_next   [P][V];
  logic [P-1:0] port_edge;
  logic [P-1:0] active_start[P][V];
  logic [P-1:0] out_stall;
  int           void_closes;
  int           next_closes;

  // Ends that the matcher saw in the cycle before the last
  logic [P-1:0][V-1:0] ovc_end_last;

  // Sink-stall close of an owed second word to be sent in the next cycle
  int          second_close_q;
  int          second_close_w;
  int          second_closes;

  // Abort in the cycle of a packet's end: the VC, its next packet when that
  // is looked up in the same cycle, and the cycle it happened
  int          end_abort_p;
  int          end_abort_v;
  bit          end_abort_lookup;
  pkt_t        end_abort_next;
  longint      end_abort_cycle;

  function automatic void fail(string msg);

    $display("ERROR cycle %0d: %s", cycle, msg);
    errors++;
    if (errors > 20) $fatal(1, "TEST FAILED");
  endfunction

  function automatic logic [P-1:0] up_mask();
    return port_up;
  endfunction

  // ==========================================================================
  // Output VC ownership of the model
  // ==========================================================================
  function automatic void acquire(int q, int w, int p, int v);
    int key;

    key = p * V + v;
    if (holder[q][w] != -1 && holder[q][w] != key) begin
      fail($sformatf("output VC %0d.%0d given to %0d.%0d while held by input VC %0d", q, w, p,
                     v, holder[q][w]));
    end
    holder[q][w] = key;
    uses[q][w]++;
  endfunction

  function automatic void give_back(int q, int w);

    uses[q][w]--;
    if (uses[q][w] <= 0) begin
      uses[q][w]   = 0;
      holder[q][w] = -1;
    end
  endfunction

  // ==========================================================================
  // Expected connection of a packet
  // ==========================================================================
  function automatic void check_conn(int p, int v, conn_t c, pkt_t k, string kind);
    logic [P-1:0] avail;
    logic [P-1:0] expect_branches;
    int           pick;

    avail = k.ports & up_mask();
    if (k.err || k.dead) begin
      fail($sformatf("%s of %0d.%0d for packet %0d that must be spilled", kind, p, v, k.id));
    end
    if (c.mcast != (k.mode == MODE_MCAST)) begin
      fail($sformatf("%s of %0d.%0d packet %0d: wrong multicast flag", kind, p, v, k.id));
    end
    case (k.mode)
      MODE_SINGLE: expect_branches = k.ports;
      MODE_MCAST:  expect_branches = avail;
      default: begin
        // First port after the pointer among the granted ones, which are
        // known only in the directed case
        expect_branches = c.branches;
        if (!$onehot(c.branches) || (c.branches & ~avail) != '0) begin
          fail($sformatf("%s of %0d.%0d packet %0d: group adaptive took %b of %b", kind, p, v,
                         k.id, c.branches, avail));
        end
        pick = 0;
        for (int q = 0; q < np; q++) if (c.branches[q]) pick = q;
        gar_ptr[p][v] = (pick + 1) % P;
        if (p == watch_p && v == watch_v) watch_picks.push_back(c.branches);
      end
    endcase
    if (c.branches != expect_branches) begin
      fail($sformatf("%s of %0d.%0d packet %0d: branches %b, expected %b", kind, p, v, k.id,
                     c.branches, expect_branches));
    end
    for (int q = 0; q < np; q++) begin
      if (c.branches[q] && int'(c.out_vc[q]) != inv[q][vn_of[p][v]]) begin
        fail($sformatf("%s of %0d.%0d packet %0d: output VC %0d on port %0d, expected %0d", kind,
                       p, v, k.id, c.out_vc[q], q, inv[q][vn_of[p][v]]));
      end
      if (c.branches[q] && c.del_mask[q] != k.del[q]) begin
        fail($sformatf("%s of %0d.%0d packet %0d: deletion bit of port %0d", kind, p, v, k.id, q));
      end
    end
    if (cycle - k.born > MAX_AGE) begin
      fail($sformatf("packet %0d of %0d.%0d waited %0d cycles", k.id, p, v, cycle - k.born));
    end
    if (k.tag != commit_edge) begin
      fail($sformatf("%s of %0d.%0d packet %0d from a lookup before the last commit", kind, p, v,
                     k.id));
    end
    for (int q = 0; q < np; q++) begin
      if (c.branches[q] && eep_edge[q][inv[q][vn_of[p][v]]]) begin
        fail($sformatf("%s of %0d.%0d packet %0d took output VC %0d.%0d while it owed EEPs", kind,
                       p, v, k.id, q, inv[q][vn_of[p][v]]));
      end
    end
    for (int q = 0; q < np; q++) begin
      if (c.branches[q]) acquire(q, inv[q][vn_of[p][v]], p, v);
    end
    connected++;
    pkt_done[k.id] = 1'b1;
    if (k.mode == MODE_MCAST && cycle - k.looked > mcast_wait_max) begin
      mcast_wait_max = cycle - k.looked;
    end
    if (p == watch_p && v == watch_v) begin
      watch_connected = cycle;
      if (check_handover && watch_due >= 0) begin
        if (cycle != watch_due) begin
          fail($sformatf("packet %0d of %0d.%0d connected %0d cycles after its lookup", k.id, p,
                         v, cycle - watch_due + 1));
        end else begin
          fast_handovers++;
        end
      end
      watch_due = -1;
    end
  endfunction

  function automatic void start_cur(int p, int v, pkt_t k, logic [P-1:0] branches, bit cut);

    cur_id[p][v]      = k.id;
    cur_pkt[p][v]     = k;
    cur_active[p][v]  = branches;
    cur_cut[p][v]     = cut;
    cur_counted[p][v] = cut;
    done_sent[p][v]   = 1'b0;
    for (int q = 0; q < np; q++) remaining[p][v][q] = k.len;
  endfunction

  // Branch q of the current packet ends by a cut, not by its tail
  function automatic void cut_branch(int p, int v, int q);

    cur_active[p][v][q] = 1'b0;
    give_back(q, inv[q][vn_of[p][v]]);
    if (!cur_counted[p][v]) exp_cut[p][v]++;
    cur_counted[p][v] = 1'b1;
    cur_cut[p][v]     = 1'b1;
    if (cur_active[p][v] == '0) expect_spill[p][v] = 1'b1;
  endfunction

  // The matcher ends the use of every output VC that an abort finds on the
  // connection at the start of the cycle, except in the cycle of the VC's
  // done
  function automatic void abort_ends(int p, int v);
    if (cur_id[p][v] == -1 || done_sent[p][v]) return;
    for (int q = 0; q < np; q++) begin
      if (active_start[p][v][q]) end_next[q][inv[q][vn_of[p][v]]] = 1'b1;
    end
  endfunction

  // Branch q of the granted next packet ends before the packet is current.
  // The cut is counted once for the packet, and a packet left with no
  // branch is spilled once it is current.
  function automatic void cut_next(int p, int v, int q);

    next_branches[p][v][q] = 1'b0;
    give_back(q, inv[q][vn_of[p][v]]);
    if (!next_cut[p][v]) exp_cut[p][v]++;
    next_cut[p][v] = 1'b1;
  endfunction

  // Owner-word close of output VC <q,w>, void when its use ended in the
  // matcher's last cycle. The close ends the one use of the output VC that
  // is open. That is the current packet's while its branch was open at the
  // start of the cycle, else the granted next packet's, which the matcher
  // may time from the cycle the current tail is in flight.
  function automatic void owner_close(int q, int w);
    close[q].valid  = 1'b1;
    close[q].second = 1'b0;
    close[q].out_vc = VC_W'(w);
    if (ovc_end[q][w]) begin
      void_closes++;
      return;
    end
    end_next[q][w] = 1'b1;
    for (int p = 0; p < np; p++) begin
      for (int v = 0; v < nv; v++) begin
        if (inv[q][vn_of[p][v]] != w) continue;
        if (cur_id[p][v] != -1 && !done_sent[p][v] && !expect_spill[p][v] &&
            cur_active[p][v][q]) begin
          cut_branch(p, v, q);
        end
        if (next_id[p][v] != -1 && next_branches[p][v][q] && !active_start[p][v][q]) begin
          cut_next(p, v, q);
          next_closes++;
        end
      end
    end
  endfunction

  // Owner registers against the model's holders
  function automatic void check_owners();
    for (int q = 0; q < np; q++) begin
      for (int w = 0; w < nv; w++) begin
        bit held;
        held = holder[q][w] != -1;
        if (u_dut.owner_q[q][w].valid != held ||
            (held && (int'(u_dut.owner_q[q][w].port) != holder[q][w] / V ||
                      u_dut.owner_q[q][w].shared != (uses[q][w] > 1)))) begin
          fail($sformatf("owner of output VC %0d.%0d: valid %0d port %0d shared %0d, %s %0d (%0d uses)",
                         q, w, u_dut.owner_q[q][w].valid, u_dut.owner_q[q][w].port,
                         u_dut.owner_q[q][w].shared, "expected input VC", holder[q][w],
                         uses[q][w]));
        end
      end
    end
  endfunction

  // ==========================================================================
  // Observation of the outputs
  // ==========================================================================
  task automatic observe();
    for (int p = 0; p < np; p++) begin
      if (events[p].err_route) obs_route[p]++;
      for (int v = 0; v < nv; v++) if (cut[p][v]) obs_cut[p][v]++;
      for (int v = 0; v < nv; v++) if (spill[p][v]) obs_spill[p][v]++;
      for (int v = 0; v < nv; v++) observe_vc(p, v);
    end
  endtask

  task automatic observe_vc(int p, int v);
    conn_t c;
    conn_t n;
    c = conn[p][v];
    n = conn_next[p][v];
    if (p == trace_p && v == trace_v && (lk_busy[p][v] || c.valid || n.valid)) begin
      $display("TRACE %0d: held %0d wait %0d want %b got %b pend %0d", cycle, u_dut.held_q[p][v],
               u_dut.wait_q[p][v], u_dut.want[p][v], u_dut.got[p][v], u_dut.pending[p][v]);
      $display("TRACE %0d: cur %0d %b next %0d %b | dut cur %0d %b del %b next %0d %b spill %0d relookup %0d front %0d busy %0d",
               cycle, cur_id[p][v], cur_active[p][v], next_id[p][v], next_branches[p][v], c.valid,
               c.branches, c.del_mask, n.valid, n.branches, spill[p][v], relookup[p][v],
               waitq[p][v].size() > 0 ? waitq[p][v][0].id : -1, lk_busy[p][v]);
    end

    if (done_sent[p][v]) begin
      cur_id[p][v]    = -1;
      done_sent[p][v] = 1'b0;
    end

    // Spills: the current packet that lost every branch, else the
    // packet at the lookup
    if (expect_spill[p][v]) begin
      if (!spill[p][v] || c.valid) begin
        fail($sformatf("%0d.%0d lost every branch and was not spilled", p, v));
      end
      expect_spill[p][v] = 1'b0;
      cur_id[p][v]       = -1;
      spilled++;
    end else if (spill[p][v]) begin
      if (waitq[p][v].size() == 0 || !lk_busy[p][v] ||
          !(waitq[p][v][0].err || waitq[p][v][0].dead)) begin
        fail($sformatf("unexpected spill of %0d.%0d", p, v));
      end else begin
        pkt_t k;
        k = waitq[p][v].pop_front();
        lk_busy[p][v] = 1'b0;
        exp_route[p]++;
        spilled++;
      end
    end

    if (relookup[p][v]) begin
      if (!lk_busy[p][v] || waitq[p][v].size() == 0) begin
        fail($sformatf("relookup of %0d.%0d with no lookup made", p, v));
      end else begin
        lk_busy[p][v] = 1'b0;
        if (waitq[p][v][0].ports_after != '0) begin
          waitq[p][v][0].ports       = waitq[p][v][0].ports_after;
          waitq[p][v][0].ports_after = '0;
        end
      end
    end

    // Promotion of the prepared packet, or a packet accepted straight
    if (c.valid && cur_id[p][v] == -1) begin
      if (next_id[p][v] != -1) begin
        logic [P-1:0] branches;
        branches = next_branches[p][v];
        if (c.branches != branches) begin
          fail($sformatf("%0d.%0d took up packet %0d with branches %b, expected %b", p, v,
                         next_id[p][v], c.branches, branches));
        end
        start_cur(p, v, next_pkt[p][v], branches, next_cut[p][v]);
        cur_time[p][v] = next_time[p][v];
        next_id[p][v] = -1;
        if (n.valid) fail($sformatf("%0d.%0d kept a next packet after taking it up", p, v));
        if (c.branches == '0) expect_spill[p][v] = 1'b1;
      end else if (waitq[p][v].size() == 0 || !lk_busy[p][v]) begin
        fail($sformatf("%0d.%0d connected with no packet looked up", p, v));
      end else begin
        pkt_t k;
        k = waitq[p][v].pop_front();
        lk_busy[p][v] = 1'b0;
        check_conn(p, v, c, k, "connection");
        start_cur(p, v, k, c.branches, 1'b0);
        cur_time[p][v] = cycle;
      end
    end else if (cur_id[p][v] != -1) begin
      if (!c.valid) begin
        fail($sformatf("%0d.%0d lost its connection", p, v));
        cur_id[p][v] = -1;
      end else if (c.branches != cur_active[p][v]) begin
        fail($sformatf("%0d.%0d branches %b, expected %b", p, v, c.branches,
                       cur_active[p][v]));
      end
    end else if (c.valid) begin
      fail($sformatf("%0d.%0d shows a connection the model does not hold", p, v));
    end

    if (n.valid && next_id[p][v] == -1) begin
      if (waitq[p][v].size() == 0 || !lk_busy[p][v]) begin
        fail($sformatf("%0d.%0d prepared with no packet looked up", p, v));
      end else begin
        pkt_t k;
        k = waitq[p][v].pop_front();
        lk_busy[p][v] = 1'b0;
        check_conn(p, v, n, k, "next connection");
        next_id[p][v]        = k.id;
        next_pkt[p][v]       = k;
        next_time[p][v]      = cycle;
        next_branches[p][v]  = n.branches;
        next_cut[p][v]       = 1'b0;
      end
    end else if (next_id[p][v] != -1 && !n.valid) begin
      fail($sformatf("%0d.%0d dropped its prepared packet", p, v));
    end else if (n.valid && n.branches != next_branches[p][v]) begin
      fail($sformatf("%0d.%0d next branches %b, expected %b", p, v, n.branches,
                     next_branches[p][v]));
    end

    // Connected while the model holds a current packet
    if (vc_connected[p][v] != (cur_id[p][v] != -1)) begin
      fail($sformatf("%0d.%0d connected flag %0d with model packet %0d", p, v, vc_connected[p][v],
                     cur_id[p][v]));
    end
  endtask

  // ==========================================================================
  // Matcher and timer stand-in
  // ==========================================================================
  task automatic drive_matcher();
    logic [P-1:0] out_used;
    logic [P-1:0] in_sent;
    int           start;

    release_s7 = '0;
    done_s7    = '0;
    close      = '0;
    abort      = '0;
    out_used   = '0;
    in_sent    = '0;
    start      = $urandom % V;

    // Ends of the matcher's last cycle
    ovc_end_last = ovc_end;
    for (int q = 0; q < np; q++) begin
      for (int w = 0; w < nv; w++) begin
        ovc_end[q][w]  = end_next[q][w] || !port_edge[q];
        end_next[q][w] = 1'b0;
      end
    end
    for (int p = 0; p < np; p++) begin
      for (int v = 0; v < nv; v++) active_start[p][v] = cur_active[p][v];
    end

    // The packet of an owed second word has released its output VC, so its
    // close ends nothing the allocator holds
    if (second_close_q >= 0) begin
      close[second_close_q].valid  = 1'b1;
      close[second_close_q].second = 1'b1;
      close[second_close_q].out_vc = VC_W'(second_close_w);
      second_close_q = -1;
      second_closes++;
    end

    for (int p = 0; p < np; p++) begin
      if ($urandom % 4 == 0 || flush[p]) continue;
      for (int i = 0; i < nv; i++) begin
        int           v;
        logic [P-1:0] sendable;
        v = (start + i) % V;
        if (cur_id[p][v] == -1 || hold[p][v] || expect_spill[p][v] || done_sent[p][v]) continue;
        sendable = cur_active[p][v] & ~out_used & ~out_stall;
        if (sendable == '0) continue;
        for (int q = 0; q < np; q++) begin
          if (!sendable[q]) continue;
          out_used[q] = 1'b1;
          remaining[p][v][q]--;
          if (remaining[p][v][q] <= 0) begin
            release_s7[q].valid  = 1'b1;
            release_s7[q].out_vc = VC_W'(inv[q][vn_of[p][v]]);
            ovc_end[q][inv[q][vn_of[p][v]]] = 1'b1;
            cur_active[p][v][q]  = 1'b0;
            give_back(q, inv[q][vn_of[p][v]]);
            if (cycle - cur_time[p][v] > hold_max) hold_max = cycle - cur_time[p][v];
          end
        end
        in_sent[p] = 1'b1;
        if (cur_active[p][v] == '0) begin
          done_s7[p].valid = 1'b1;
          done_s7[p].vc    = VC_W'(v);
          done_sent[p][v]  = 1'b1;
          if (check_handover && p == watch_p && v == watch_v && waitq[p][v].size() > 0) begin
            if (next_id[p][v] == -1) fail("tail granted before the next packet was prepared");
            else handovers++;
          end

          // The tail has reached every branch, so the abort cuts nothing.
          // The VC is held again so that its next packet keeps its output VCs.
          if (p == end_abort_p && v == end_abort_v) begin
            abort[p].valid  = 1'b1;
            abort[p].vc     = VC_W'(v);
            hold[p][v]      = 1'b1;
            end_abort_p     = -1;
            end_abort_cycle = cycle;
            if (end_abort_lookup) begin
              waitq[p][v].push_back(end_abort_next);
              prio_p.push_back(p);
              prio_v.push_back(v);
            end
          end
        end
        break;
      end
    end

    // The stall timers abort the open packets of a flushed port in turn
    for (int p = 0; p < np; p++) begin
      if (!flush[p]) continue;
      for (int v = 0; v < nv; v++) begin
        if (cur_id[p][v] != -1 && !done_sent[p][v] && !expect_spill[p][v]) begin
          abort[p].valid = 1'b1;
          abort[p].vc    = VC_W'(v);
          abort_ends(p, v);
          for (int q = 0; q < np; q++) if (cur_active[p][v][q]) cut_branch(p, v, q);
          break;
        end
      end
    end

    if (!random_faults) return;

    // Sink-stall close of a branch that did not move in this cycle
    if ($urandom % 150 == 0) begin
      int q;
      q = $urandom % P;
      if (!out_used[q]) begin
        for (int p = 0; p < P && !close[q].valid; p++) begin
          for (int v = 0; v < V && !close[q].valid; v++) begin
            if (cur_id[p][v] != -1 && !done_sent[p][v] && !expect_spill[p][v] &&
                cur_active[p][v][q]) begin
              owner_close(q, inv[q][vn_of[p][v]]);
            end
          end
        end
      end
    end

    // Sink-stall close of a granted next packet's branch that its current
    // packet does not hold. The matcher drops the run formed in the cycle of
    // an end, so no close lands in the cycle after one.
    if ($urandom % 40 == 0) begin
      int q;
      q = $urandom % P;
      if (!out_used[q] && port_up[q]) begin
        for (int p = 0; p < P && !close[q].valid; p++) begin
          for (int v = 0; v < V && !close[q].valid; v++) begin
            if (next_id[p][v] != -1 && next_branches[p][v][q] && !active_start[p][v][q] &&
                !ovc_end_last[q][inv[q][vn_of[p][v]]]) begin
              owner_close(q, inv[q][vn_of[p][v]]);
            end
          end
        end
      end
    end

    // Sink-stall close raised before an end of its output VC and landing in
    // the cycle after it
    if ($urandom % 20 == 0) begin
      int q;
      int first;
      q     = $urandom % P;
      first = $urandom % V;
      for (int i = 0; i < nv && !close[q].valid && port_up[q]; i++) begin
        if (ovc_end[q][(first + i) % V]) owner_close(q, (first + i) % V);
      end
    end

    // Sink-stall close of an owed second word, on any output VC
    if ($urandom % 150 == 0) begin
      int q;
      q = $urandom % P;
      if (!close[q].valid) begin
        close[q].valid  = 1'b1;
        close[q].second = 1'b1;
        close[q].out_vc = VC_W'($urandom % V);
        second_closes++;
      end
    end

    // Source-stall abort of a packet that did not move in this cycle
    if ($urandom % 300 == 0) begin
      int p;
      int v;
      p = $urandom % P;
      v = $urandom % V;
      if (!in_sent[p] && !flush[p] && cur_id[p][v] != -1 && !done_sent[p][v] &&
          !expect_spill[p][v]) begin
        abort[p].valid = 1'b1;
        abort[p].vc    = VC_W'(v);
        abort_ends(p, v);
        for (int q = 0; q < np; q++) if (cur_active[p][v][q]) cut_branch(p, v, q);
      end
    end
  endtask

  // A port going down cuts every branch to it
  task automatic set_port(int q, bit up);
    if (!up) begin
      for (int p = 0; p < np; p++) begin
        for (int v = 0; v < nv; v++) begin
          if (cur_id[p][v] != -1 && !done_sent[p][v] && cur_active[p][v][q]) cut_branch(p, v, q);
          if (next_id[p][v] != -1 && next_branches[p][v][q]) cut_next(p, v, q);
        end
      end
    end
    port_up[q] = up;
  endtask

  // ==========================================================================
  // Lookups, two per cycle
  // ==========================================================================
  int lookup_start;
  int prio_p[$];
  int prio_v[$];

  task automatic drive_lookups();
    int k;
    result = '0;
    k      = 0;

    // Directed cases name VCs whose lookups go first, in one cycle
    while (prio_p.size() > 0 && k < NUM_LOOKUPS) begin
      int p;
      int v;
      p = prio_p.pop_front();
      v = prio_v.pop_front();
      issue(k, p, v);
      k++;
    end

    for (int i = 0; i < P * V && k < NUM_LOOKUPS; i++) begin
      int p;
      int v;
      p = ((lookup_start + i) / V) % P;
      v = (lookup_start + i) % V;
      if (lk_busy[p][v] || waitq[p][v].size() == 0 || next_id[p][v] != -1 || flush[p]) continue;
      if (waitq[p][v][0].born > cycle) continue;
      if ($urandom % 4 == 0 && !(check_handover && p == watch_p && v == watch_v)) continue;
      issue(k, p, v);
      k++;
    end
    lookup_start = (lookup_start + 7) % (P * V);
  endtask

  task automatic issue(int k, int p, int v);
    pkt_t        pk;
    lookup_res_t r;
    pk           = waitq[p][v][0];
    r            = '0;
    r.valid      = 1'b1;
    r.in_port    = PORT_W'(p);
    r.in_vc      = VC_W'(v);
    r.mode       = pk.mode;
    r.vn         = VN_W'(vn_of[p][v]);
    r.commit_tag = pk.stale ? commit_cnt - 1'b1 : commit_cnt;
    waitq[p][v][0].tag = r.commit_tag;
    if (pk.err) begin
      r.err = LKERR_BAD_ROUTE;
    end else begin
      r.err      = LKERR_NONE;
      r.ports    = pk.ports;
      r.del_mask = pk.del;
      for (int q = 0; q < np; q++) begin
        if (pk.ports[q]) r.out_vc[q] = VC_W'(inv[q][vn_of[p][v]]);
      end
    end
    if (p == trace_p && v == trace_v) begin
      $display("TRACE %0d: lookup %0d of packet %0d ports %b del %b tag %0d", cycle, k, pk.id,
               pk.ports, pk.del, r.commit_tag);
    end
    // The watched VC's output VC is still held by its current packet, and no
    // other input asks for it, so the result takes it over at once
    if (check_handover && p == watch_p && v == watch_v) begin
      watch_due = (watch_holds && !pk.stale && !pk.err) ? cycle + 1 : -1;
    end
    if (pk.looked < 0 || pk.stale) waitq[p][v][0].looked = cycle;
    waitq[p][v][0].stale = 1'b0;
    result[k]            = r;
    lk_busy[p][v]        = 1'b1;
    lk_cycle[p][v]       = cycle;
    lk_doomed[p][v]      = 1'b0;
  endtask

  // ==========================================================================
  // Packets
  // ==========================================================================
  function automatic pkt_t make_pkt(route_mode_e mode, logic [P-1:0] ports, int len);
    pkt_t k;
    k.id          = next_pkt_id++;
    k.mode        = mode;
    k.ports       = ports;
    k.del         = P'($urandom);
    k.len         = len;
    k.err         = 1'b0;
    k.dead        = 1'b0;
    k.stale       = 1'b0;
    k.tag         = '0;
    k.ports_after = '0;
    k.born        = cycle;
    k.looked      = -1;
    return k;
  endfunction

  function automatic logic [P-1:0] random_set(int count, int skip);
    logic [P-1:0] set;
    set = '0;
    while ($countones(set) < count) begin
      int q;
      q = 1 + $urandom % (P - 1);
      if (q != skip) set[q] = 1'b1;
    end
    return set;
  endfunction

  function automatic void add_random(int p, int v);
    pkt_t k;
    int   pick;
    pick = $urandom % 100;
    if (pick < 65) k = make_pkt(MODE_SINGLE, random_set(1, -1), 1 + $urandom % 6);
    else if (pick < 80) k = make_pkt(MODE_MCAST, random_set(2 + $urandom % 2, -1), 1 + $urandom % 6);
    else if (pick < 93) k = make_pkt(MODE_GAR, random_set(2 + $urandom % 2, -1), 1 + $urandom % 6);
    else begin
      k     = make_pkt(MODE_SINGLE, '0, 1);
      k.err = 1'b1;
    end
    k.stale = ($urandom % 20) == 0;
    waitq[p][v].push_back(k);
  endfunction

  // VC of VN n on input port p
  function automatic int vc_of(int p, int n);
    for (int v = 0; v < nv; v++) if (vn_of[p][v] == n) return v;
    return -1;
  endfunction

  function automatic void add(int p, int n, route_mode_e mode, logic [P-1:0] ports, int len);
    waitq[p][vc_of(p, n)].push_back(make_pkt(mode, ports, len));
  endfunction

  function automatic bit idle();
    for (int p = 0; p < np; p++) begin
      for (int v = 0; v < nv; v++) begin
        if (waitq[p][v].size() != 0 || cur_id[p][v] != -1 || next_id[p][v] != -1) return 1'b0;
        if (expect_spill[p][v]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // Clocking
  // ==========================================================================
  // Input buffer stand-in: a spill runs for a few cycles from the second
  // cycle after its request
  int spill_run[P][V];

  task automatic drive_spilling();
    for (int p = 0; p < np; p++) begin
      for (int v = 0; v < nv; v++) begin
        if (spill[p][v]) spill_run[p][v] = 1 + $urandom % 5;
        else if (spill_run[p][v] > 0) spill_run[p][v]--;
        spilling[p][v] = spill_run[p][v] > 0 && !spill[p][v];
      end
    end
  endtask

  // Flush: the buffer is emptied, so every packet of the port that holds no
  // connection is gone, the one at its lookup included
  task automatic drop_flushed();
    for (int p = 0; p < np; p++) begin
      if (!flush[p]) continue;
      for (int v = 0; v < nv; v++) begin
        if (lk_busy[p][v] && lk_doomed[p][v] && lk_cycle[p][v] < cycle) exp_route[p]++;
        flushed += waitq[p][v].size();
        waitq[p][v].delete();
        lk_busy[p][v] = 1'b0;
      end
    end
  endtask

  task automatic drive_flush();
    for (int p = 0; p < np; p++) begin
      flush[p] = flush_left[p] > 0;
      if (flush_left[p] > 0) flush_left[p]--;
    end
  endtask

  // Owed EEPs of the output VCs and commits, at random
  task automatic drive_random_inputs();
    for (int q = 0; q < np; q++) begin
      for (int w = 0; w < nv; w++) begin
        if (eep_full[q][w]) eep_full[q][w] = ($urandom % 12) != 0;
        else eep_full[q][w] = ($urandom % 600) == 0;
      end
    end
    if ($urandom % 700 == 0) begin
      commit_cnt = commit_cnt + 1'b1;
      commits++;
    end
    if ($urandom % 1500 == 0) begin
      int p;
      p = $urandom % P;
      if (flush_left[p] == 0) flush_left[p] = 10 + $urandom % 50;
    end
  endtask

  task automatic step();
    commit_edge = commit_cnt;
    eep_edge    = eep_full;
    port_edge   = port_up;
    @(negedge clk);
    cycle++;
    drive_spilling();
    observe();
    check_owners();
    watch_holds = check_handover && watch_p >= 0 && cur_id[watch_p][watch_v] != -1 &&
                  cur_active[watch_p][watch_v] != '0;
    drive_flush();
    drive_matcher();
    drive_lookups();
    drop_flushed();
    if (random_faults) drive_random_inputs();

    // A failed lookup issued in this cycle is judged with this commit count
    for (int p = 0; p < np; p++) begin
      for (int v = 0; v < nv; v++) begin
        if (lk_busy[p][v] && lk_cycle[p][v] == cycle) begin
          lk_doomed[p][v] = (waitq[p][v][0].err || waitq[p][v][0].dead) &&
                            waitq[p][v][0].tag == commit_cnt;
        end
      end
    end
  endtask

  task automatic run_until_idle(int limit, string phase);
    int n;
    n = 0;
    while (!idle()) begin
      step();
      n++;
      if (n > limit) begin
        fail($sformatf("%s did not finish in %0d cycles", phase, limit));
        for (int p = 0; p < np; p++) begin
          for (int v = 0; v < nv; v++) begin
            if (waitq[p][v].size() != 0 || cur_id[p][v] != -1 || next_id[p][v] != -1) begin
              $display("  %0d.%0d waiting %0d cur %0d next %0d busy %0d", p, v,
                       waitq[p][v].size(), cur_id[p][v], next_id[p][v], lk_busy[p][v]);
            end
          end
        end
        $fatal(1, "TEST FAILED");
      end
    end
    repeat (20) step();
  endtask

  task automatic wait_connected(int p, int v, int limit, string what);
    int n;
    n = 0;
    while (cur_id[p][v] == -1 && next_id[p][v] == -1) begin
      step();
      n++;
      if (n > limit) begin
        fail($sformatf("%s: %0d.%0d not connected within %0d cycles", what, p, v, limit));
        return;
      end
    end
  endtask

  // ==========================================================================
  // Test cases
  // ==========================================================================
  task automatic case_random(int packets);
    random_faults = 1'b1;
    for (int i = 0; i < packets; i++) begin
      add_random($urandom % P, $urandom % V);
      if (i % 8 == 0) step();
    end
    run_until_idle(40000, "random traffic");
    random_faults = 1'b0;
    eep_full      = '0;
    repeat (5) step();
  endtask

  // Two multicasts with overlapping port sets in one VN arrive in the same
  // cycle, among unicast traffic of that VN to the same ports
  task automatic case_overlap();
    int n;
    int p1, v1, p2, v2;
    int id1, id2;
    longint t0;
    n  = 3;
    p1 = 1;
    p2 = 2;
    v1 = vc_of(p1, n);
    v2 = vc_of(p2, n);
    for (int i = 0; i < 30; i++) begin
      add(3, n, MODE_SINGLE, P'(1) << (4 + $urandom % 4), 3 + $urandom % 4);
      add(8, n, MODE_SINGLE, P'(1) << (4 + $urandom % 4), 3 + $urandom % 4);
      add(9, n, MODE_SINGLE, P'(1) << (4 + $urandom % 4), 3 + $urandom % 4);
    end
    repeat (30) step();
    id1 = next_pkt_id;
    waitq[p1][v1].push_back(make_pkt(MODE_MCAST, 10'b0001110000, 4));
    id2 = next_pkt_id;
    waitq[p2][v2].push_back(make_pkt(MODE_MCAST, 10'b0011100000, 4));
    prio_p.push_back(p1);
    prio_v.push_back(v1);
    prio_p.push_back(p2);
    prio_v.push_back(v2);
    t0 = cycle;
    while (!pkt_done.exists(id1) || !pkt_done.exists(id2)) begin
      step();
      if (cycle - t0 > 400) begin
        fail("overlapping multicasts not both connected within 400 cycles");
        break;
      end
    end
    $display("overlap: multicasts connected %0d cycles after their lookups", cycle - t0);
    run_until_idle(5000, "overlapping multicasts");
  endtask

  // Two group-adaptive ports free in the same cycle and are used in turn
  task automatic case_gar();
    int n;
    int pa, va;
    n  = 6;
    pa = 1;
    va = vc_of(pa, n);
    add(2, n, MODE_SINGLE, 10'b0001000000, 1);
    add(3, n, MODE_SINGLE, 10'b0010000000, 1);
    hold[2][vc_of(2, n)] = 1'b1;
    hold[3][vc_of(3, n)] = 1'b1;
    repeat (10) step();
    watch_p = pa;
    watch_v = va;
    watch_picks.delete();
    for (int i = 0; i < 6; i++) waitq[pa][va].push_back(make_pkt(MODE_GAR, 10'b0011000000, 3));
    repeat (10) step();
    if (cur_id[pa][va] != -1) fail("group adaptive request connected while both ports were held");
    hold[2][vc_of(2, n)] = 1'b0;
    hold[3][vc_of(3, n)] = 1'b0;
    run_until_idle(2000, "group adaptive");
    if (watch_picks.size() != 6) fail($sformatf("%0d group adaptive picks seen", watch_picks.size()));
    for (int i = 1; i < watch_picks.size(); i++) begin
      if (watch_picks[i] == watch_picks[i-1]) begin
        fail($sformatf("group adaptive took port set %b twice in a row", watch_picks[i]));
      end
    end
    watch_p = -1;
  endtask

  // A reservation is discarded when a commit makes its lookup stale, so the
  // old branches serve other inputs again
  task automatic case_commit_reservation();
    int n;
    int pm, vm, pu, vu, pb4, pb5;
    longint t0;
    n   = 5;
    pm  = 1;
    pu  = 6;
    pb4 = 2;
    pb5 = 3;
    vm  = vc_of(pm, n);
    vu  = vc_of(pu, n);
    mcast_wait = MCAST_WAIT_W'(16);
    add(pb4, n, MODE_SINGLE, 10'b0000010000, 2);
    add(pb5, n, MODE_SINGLE, 10'b0000100000, 2);
    hold[pb4][vc_of(pb4, n)] = 1'b1;
    hold[pb5][vc_of(pb5, n)] = 1'b1;
    repeat (10) step();
    begin
      pkt_t k;
      k = make_pkt(MODE_MCAST, 10'b0000110000, 2);
      k.ports_after = 10'b0011000000;
      waitq[pm][vm].push_back(k);
    end
    repeat (60) step();
    add(pu, n, MODE_SINGLE, 10'b0000010000, 2);
    repeat (10) step();

    // Port 4 frees while the multicast still waits for port 5
    hold[pb4][vc_of(pb4, n)] = 1'b0;
    repeat (40) step();
    if (cur_id[pu][vu] != -1 || next_id[pu][vu] != -1) begin
      fail("unicast granted an output VC reserved by a waiting multicast");
    end
    if (cur_id[pm][vm] != -1 || next_id[pm][vm] != -1) begin
      fail("multicast connected while one branch was held");
    end

    // The commit discards the reservation and the multicast moves
    commit_cnt = commit_cnt + 1'b1;
    t0 = cycle;
    wait_connected(pu, vu, 12, "unicast after commit");
    $display("commit: unicast connected %0d cycles after the commit", cycle - t0);
    wait_connected(pm, vm, 50, "multicast after its repeated lookup");
    hold[pb5][vc_of(pb5, n)] = 1'b0;
    run_until_idle(2000, "commit and reservation");
  endtask

  // Port down: single spilled, multicast drops the branch, group adaptive
  // skips the port, open branches are cut
  task automatic case_port_down();
    int n;
    pkt_t k;
    n = 2;
    add(4, n, MODE_SINGLE, 10'b1000000000, 50);
    add(5, n, MODE_MCAST, 10'b0011000000, 50);
    hold[4][vc_of(4, n)] = 1'b1;
    hold[5][vc_of(5, n)] = 1'b1;
    repeat (20) step();
    set_port(9, 1'b0);
    set_port(6, 1'b0);
    set_port(8, 1'b0);
    repeat (5) step();
    hold[5][vc_of(5, n)] = 1'b0;

    k      = make_pkt(MODE_SINGLE, 10'b0100000000, 2);
    k.dead = 1'b1;
    waitq[1][vc_of(1, n)].push_back(k);
    add(2, n, MODE_MCAST, 10'b0110000000, 2);
    add(3, n, MODE_GAR, 10'b0110000000, 2);
    add(3, n, MODE_GAR, 10'b0110000000, 2);
    run_until_idle(3000, "port down");
    hold[4][vc_of(4, n)] = 1'b0;
    set_port(9, 1'b1);
    set_port(6, 1'b1);
    set_port(8, 1'b1);
    repeat (5) step();
  endtask

  // Five overlapping multicast streams in one VN, each multicast accepted
  // within the wait bound of the reservation rule
  task automatic case_reservation_bound();
    int           n;
    longint       bound;
    logic [P-1:0] sets[5];
    n          = 4;
    mcast_wait = MCAST_WAIT_W'(16);
    sets[0]    = 10'b0000110000;
    sets[1]    = 10'b0011000000;
    sets[2]    = 10'b0001100000;
    sets[3]    = 10'b0010010000;
    sets[4]    = 10'b0011110000;
    hold_max       = 0;
    mcast_wait_max = 0;
    for (int i = 0; i < 12; i++) begin
      for (int s = 0; s < 5; s++) add(1 + s, n, MODE_MCAST, sets[s], 2 + $urandom % 4);
      add(8, n, MODE_SINGLE, P'(1) << (4 + $urandom % 4), 2 + $urandom % 4);
      add(9, n, MODE_SINGLE, P'(1) << (4 + $urandom % 4), 2 + $urandom % 4);
    end
    run_until_idle(20000, "overlapping multicast streams");
    bound = 16 + 10 * (hold_max + 2);
    $display("reservation: longest multicast wait %0d cycles, bound %0d (hold %0d)",
             mcast_wait_max, bound, hold_max);
    if (mcast_wait_max > bound) begin
      fail($sformatf("multicast waited %0d cycles, bound %0d", mcast_wait_max, bound));
    end
  endtask

  // Back-to-back packets of one VC: the next is prepared before the tail
  task automatic case_handover();
    int n;
    n              = 1;
    watch_p        = 4;
    watch_v        = vc_of(4, n);
    check_handover = 1'b1;
    handovers      = 0;
    fast_handovers = 0;
    watch_due      = -1;
    for (int i = 0; i < 12; i++) add(4, n, MODE_SINGLE, 10'b1000000000, 4);
    run_until_idle(2000, "hand-over");
    check_handover = 1'b0;
    if (handovers < 10) fail($sformatf("only %0d prepared hand-overs", handovers));
    if (fast_handovers < 8) fail($sformatf("only %0d hand-overs at the lookup result", fast_handovers));
    watch_p = -1;
  endtask

  // An output VC that owes too many EEPs takes no new owner, whether by a
  // grant, by a hand-over to the next packet of its VC or by a reservation
  task automatic case_eep();
    int n;
    int pa, va, pb, vb, pm, vm;
    int wa, wb;
    n  = 3;
    pa = 1;
    pb = 4;
    pm = 2;
    va = vc_of(pa, n);
    vb = vc_of(pb, n);
    vm = vc_of(pm, n);
    wa = inv[5][n];
    wb = inv[6][n];
    mcast_wait = MCAST_WAIT_W'(16);

    eep_full[5][wa] = 1'b1;
    add(pa, n, MODE_SINGLE, 10'b0000100000, 2);
    repeat (30) step();
    if (cur_id[pa][va] != -1 || next_id[pa][va] != -1) begin
      fail("unicast took an output VC that owed EEPs");
    end
    add(pm, n, MODE_MCAST, 10'b0010100000, 2);
    repeat (60) step();
    if (cur_id[pm][vm] != -1 || next_id[pm][vm] != -1) begin
      fail("reserving multicast took an output VC that owed EEPs");
    end
    eep_full[5][wa] = 1'b0;
    run_until_idle(2000, "grants after the owed EEPs");

    // The next packet of a VC is not handed its predecessor's output VC
    hold[pb][vb] = 1'b1;
    add(pb, n, MODE_SINGLE, 10'b0001000000, 3);
    wait_connected(pb, vb, 20, "first packet of the hand-over");
    eep_full[6][wb] = 1'b1;
    add(pb, n, MODE_SINGLE, 10'b0001000000, 3);
    repeat (20) step();
    if (next_id[pb][vb] != -1) fail("next packet handed an output VC that owed EEPs");
    hold[pb][vb] = 1'b0;
    repeat (20) step();
    if (cur_id[pb][vb] != -1 || next_id[pb][vb] != -1) begin
      fail("next packet took a released output VC that owed EEPs");
    end
    eep_full[6][wb] = 1'b0;
    wait_connected(pb, vb, 10, "next packet after the owed EEPs");
    run_until_idle(2000, "hand-over after the owed EEPs");
  endtask

  // A flush drops the port's waiting requests, its reservation and a lookup
  // result that arrives during it. The port's packets after the flush leave
  // on their own routes.
  task automatic case_flush();
    int n;
    int nm;
    int nl;
    int pf, vf, vm, vl;
    int pu, vu;
    int ph, pr;
    longint t0;
    n  = 2;
    nm = 5;
    nl = 7;
    pf = 7;
    pu = 8;
    ph = 2;
    pr = 3;
    vf = vc_of(pf, n);
    vm = vc_of(pf, nm);
    vl = vc_of(pf, nl);
    vu = vc_of(pu, nm);
    mcast_wait = MCAST_WAIT_W'(16);

    // Output VCs held by packets that do not move
    add(ph, n, MODE_SINGLE, 10'b0000010000, 2);
    add(pr, nm, MODE_SINGLE, 10'b0000100000, 2);
    hold[ph][vc_of(ph, n)]  = 1'b1;
    hold[pr][vc_of(pr, nm)] = 1'b1;
    repeat (10) step();

    // A unicast and a reserving multicast of the flushed port wait for them
    add(pf, n, MODE_SINGLE, 10'b0000010000, 3);
    add(pf, nm, MODE_MCAST, 10'b0001100000, 3);
    repeat (40) step();
    if (!u_dut.held_q[pf][vm]) fail("setup: the multicast holds no reservation");
    add(pu, nm, MODE_SINGLE, 10'b0001000000, 2);
    repeat (20) step();
    if (cur_id[pu][vu] != -1 || next_id[pu][vu] != -1) fail("unicast took a reserved output VC");

    // A result for a free output VC arrives in the first cycle of the flush
    waitq[pf][vl].push_back(make_pkt(MODE_SINGLE, 10'b0000001000, 2));
    prio_p.push_back(pf);
    prio_v.push_back(vl);
    flush_left[pf] = 40;
    t0 = cycle;
    wait_connected(pu, vu, 12, "unicast after the flush dropped the reservation");
    $display("flush: unicast connected %0d cycles after the flush began", cycle - t0);
    while (flush_left[pf] > 0 || flush[pf]) step();
    for (int v = 0; v < nv; v++) begin
      if (cur_id[pf][v] != -1 || next_id[pf][v] != -1) begin
        fail($sformatf("flushed port kept a connection on VC %0d", v));
      end
    end

    // The held output VCs free while the port sends packets on other routes
    hold[ph][vc_of(ph, n)]  = 1'b0;
    hold[pr][vc_of(pr, nm)] = 1'b0;
    add(pf, n, MODE_SINGLE, 10'b0100000000, 3);
    add(pf, nm, MODE_SINGLE, 10'b1000000000, 3);
    add(pf, nl, MODE_SINGLE, 10'b0000000100, 3);
    run_until_idle(3000, "flush");
  endtask

  // A source abort lands in the cycle of a packet's done. The packet's tail
  // has reached every branch, so nothing is cut or spilled, and the next
  // packet of the VC keeps the same output VCs while a packet of another
  // port waits for one of them. The next packet is either prepared before
  // the tail or passes straight to current on its lookup result in the
  // done cycle.
  task automatic case_abort_at_end(int pa, int pb, int n, route_mode_e mode,
                                   logic [P-1:0] ports, bit same_cycle);
    int           va;
    int           vb;
    int           id_next;
    int           q;
    int           cuts_a;
    int           cuts_b;
    logic [P-1:0] branches;
    va = vc_of(pa, n);
    vb = vc_of(pb, n);
    q  = 0;
    for (int j = np - 1; j >= 0; j--) if (ports[j]) q = j;
    cuts_a = exp_cut[pa][va];
    cuts_b = exp_cut[pb][vb];

    // First packet held on its output VCs
    hold[pa][va] = 1'b1;
    waitq[pa][va].push_back(make_pkt(mode, ports, 3));
    wait_connected(pa, va, 20, "abort at end, first packet");
    repeat (3) step();

    // Its successor is prepared at its result, or kept back for the done cycle
    id_next = next_pkt_id;
    if (same_cycle) begin
      end_abort_next = make_pkt(mode, ports, 3);
    end else begin
      waitq[pa][va].push_back(make_pkt(mode, ports, 3));
      repeat (10) step();
      if (next_id[pa][va] != id_next) fail("abort at end: next packet not prepared");
      add(pb, n, MODE_SINGLE, P'(1) << q, 2);
      repeat (10) step();
    end

    // The tail is sent and the abort arrives with its done
    end_abort_p      = pa;
    end_abort_v      = va;
    end_abort_lookup = same_cycle;
    end_abort_cycle  = -1;
    hold[pa][va]     = 1'b0;
    for (int i = 0; i < 40 && end_abort_cycle < 0; i++) step();
    if (end_abort_cycle < 0) begin
      fail("abort at end: the first packet's tail was not sent");
      end_abort_p = -1;
    end
    step();
    if (cur_id[pa][va] != id_next) begin
      fail($sformatf("abort at end: %0d.%0d holds packet %0d in the cycle after the done, expected %0d",
                     pa, va, cur_id[pa][va], id_next));
    end
    if (same_cycle) begin
      add(pb, n, MODE_SINGLE, P'(1) << q, 2);
    end

    // The next packet keeps its output VCs and the other port waits
    branches = cur_active[pa][va];
    repeat (30) step();
    if (cur_id[pa][va] != id_next || cur_active[pa][va] != branches) begin
      fail($sformatf("abort at end: %0d.%0d lost packet %0d or its branches", pa, va, id_next));
    end
    if (cur_id[pb][vb] != -1 || next_id[pb][vb] != -1) begin
      fail($sformatf("abort at end: %0d.%0d took output VC %0d.%0d from the next packet", pb, vb,
                     q, inv[q][n]));
    end
    if (exp_cut[pa][va] != cuts_a || obs_cut[pa][va] != cuts_a) begin
      fail($sformatf("abort at end: %0d.%0d counted %0d lost branches, expected none", pa, va,
                     obs_cut[pa][va] - cuts_a));
    end

    $display("abort at end: %s %s, done and abort at cycle %0d, packet %0d kept output VC %0d.%0d",
             mode.name(), same_cycle ? "passed at its result" : "prepared", end_abort_cycle,
             id_next, q, inv[q][n]);

    hold[pa][va] = 1'b0;
    run_until_idle(500, "abort at end");
    if (obs_cut[pb][vb] != cuts_b) fail("abort at end: the waiting packet lost a branch");
  endtask

  // The deleted tail of a packet of <pd,vd> releases output VC <qo,w> and
  // owes its second word, and the packet of <pn,vn> takes the output VC,
  // by its current connection or, with a packet of its own still open to
  // port qh, by a granted next one. The sink-stall close of the second word
  // closes the deleted tail's branch alone, so the owner keeps the output
  // VC and loses no branch, and a later packet of <pd,vd> for the output VC
  // waits until the owner's packet has gone.
  task automatic case_second_close(bit owner_next);
    int     n;
    int     pd, vd, pn, vn;
    int     qh, qo, w;
    int     cuts;
    int     id_owner;
    int     id_later;
    string  what;
    longint t0;
    n    = 1;
    pd   = 3;
    pn   = 4;
    qh   = 5;
    qo   = 6;
    vd   = vc_of(pd, n);
    vn   = vc_of(pn, n);
    w    = inv[qo][n];
    cuts = exp_cut[pn][vn];
    what = owner_next ? "second close, next owner" : "second close, current owner";

    // Open packet of the owner's input VC
    hold[pn][vn] = 1'b1;
    if (owner_next) begin
      add(pn, n, MODE_SINGLE, P'(1) << qh, 20);
      wait_connected(pn, vn, 20, what);
    end

    // The deleted packet holds the output VC while the owner's packet asks
    // for it, then leaves
    hold[pd][vd] = 1'b1;
    add(pd, n, MODE_SINGLE, P'(1) << qo, 2);
    wait_connected(pd, vd, 20, what);
    id_owner = next_pkt_id;
    add(pn, n, MODE_SINGLE, P'(1) << qo, 4);
    repeat (10) step();
    hold[pd][vd] = 1'b0;
    t0 = cycle;
    while ((owner_next ? next_id[pn][vn] : cur_id[pn][vn]) != id_owner) begin
      step();
      if (cycle - t0 > 40) begin
        fail($sformatf("%s: packet %0d did not take output VC %0d.%0d", what, id_owner, qo, w));
        break;
      end
    end

    // The close of the second word arrives a few cycles later
    repeat (4) step();
    second_close_q = qo;
    second_close_w = w;
    repeat (3) step();
    if (holder[qo][w] != pn * V + vn) begin
      fail($sformatf("%s: model lost the owner of %0d.%0d", what, qo, w));
    end
    if ((owner_next ? next_id[pn][vn] : cur_id[pn][vn]) != id_owner) begin
      fail($sformatf("%s: %0d.%0d lost packet %0d", what, pn, vn, id_owner));
    end

    // A later packet for the output VC waits for the owner
    id_later = next_pkt_id;
    add(pd, n, MODE_SINGLE, P'(1) << qo, 6);
    repeat (30) step();
    if (cur_id[pd][vd] == id_later || next_id[pd][vd] == id_later) begin
      fail($sformatf("%s: packet %0d took output VC %0d.%0d from its owner", what, id_later, qo,
                     w));
    end

    hold[pn][vn] = 1'b0;
    run_until_idle(1000, what);
    if (exp_cut[pn][vn] != cuts || obs_cut[pn][vn] != cuts) begin
      fail($sformatf("%s: %0d.%0d counted %0d lost branches, expected none", what, pn, vn,
                     obs_cut[pn][vn] - cuts));
    end
    $display("%s: packet %0d kept output VC %0d.%0d, packet %0d waited for it", what, id_owner,
             qo, w, id_later);
  endtask

  // A source abort of <p,v> in the cycle just driven
  function automatic void directed_abort(int p, int v);
    abort[p].valid = 1'b1;
    abort[p].vc    = VC_W'(v);
    abort_ends(p, v);
    for (int q = 0; q < np; q++) if (cur_active[p][v][q]) cut_branch(p, v, q);
  endfunction

  // Open packet of four words held on its input VC, and a next packet of
  // three words prepared behind it
  task automatic open_with_next(int pa, int va, route_mode_e cur_mode, logic [P-1:0] cur_ports,
                                route_mode_e next_mode, logic [P-1:0] next_ports, string what,
                                output int id_first, output int id_next);
    hold[pa][va] = 1'b1;
    id_first = next_pkt_id;
    waitq[pa][va].push_back(make_pkt(cur_mode, cur_ports, 4));
    wait_connected(pa, va, 20, what);
    repeat (3) step();
    id_next = next_pkt_id;
    waitq[pa][va].push_back(make_pkt(next_mode, next_ports, 3));
    repeat (10) step();
    if (cur_id[pa][va] != id_first || next_id[pa][va] != id_next) begin
      fail($sformatf("%s: packets %0d and %0d not connected and prepared", what, id_first,
                     id_next));
    end
  endtask

  // The multicast of <pa,va> holds output VCs on ports qa and qb, and its
  // next packet has been handed both. The matcher sees the use of <qa,wa>
  // end by an abort, by the tail on qa while qb stalls, or by port qa going
  // down for one cycle, and an owner-word close of <qa,wa> raised before the
  // end lands in the cycle after it. The close is void. The open packet
  // loses no further branch and the next packet keeps the output VC while a
  // packet of port pb waits for it. After the port loss nothing holds the
  // output VC, and a packet of port pb that arrives then takes it and keeps
  // its branch.
  task automatic case_void_close(int kind);
    int           n;
    int           pa, va, pb, vb;
    int           qa, qb, wa;
    int           id_first;
    int           id_next;
    int           cuts_a;
    int           cuts_b;
    int           voids;
    bit           released;
    logic [P-1:0] ports;
    string        what;
    n     = 2;
    pa    = 1;
    pb    = 5;
    qa    = 6;
    qb    = 7;
    va    = vc_of(pa, n);
    vb    = vc_of(pb, n);
    wa    = inv[qa][n];
    ports = (P'(1) << qa) | (P'(1) << qb);
    what  = kind == 0 ? "void close after an abort" :
            kind == 1 ? "void close after a tail" : "void close after a port loss";
    voids = void_closes;

    // Open multicast and its next packet on the same output VCs
    open_with_next(pa, va, MODE_MCAST, ports, MODE_MCAST, ports, what, id_first, id_next);
    // A unicast request that waits through a port loss is spilled, so the
    // packet of port pb arrives after it in that case
    if (kind != 2) add(pb, n, MODE_SINGLE, P'(1) << qa, 2);
    repeat (10) step();

    // End of the use in the matcher's last cycle
    case (kind)
      0: begin
        directed_abort(pa, va);
        step();
      end
      1: begin
        out_stall[qb] = 1'b1;
        hold[pa][va]  = 1'b0;
        released      = 1'b0;
        for (int i = 0; i < 40 && !released; i++) begin
          step();
          released = release_s7[qa].valid && int'(release_s7[qa].out_vc) == wa;
        end
        hold[pa][va] = 1'b1;
        if (!released) fail($sformatf("%s: tail on port %0d not sent", what, qa));
      end
      default: begin
        set_port(qa, 1'b0);
        step();
        set_port(qa, 1'b1);
      end
    endcase
    cuts_a = exp_cut[pa][va];
    cuts_b = exp_cut[pb][vb];
    if (!ovc_end[qa][wa]) fail($sformatf("%s: bench marks no end of %0d.%0d", what, qa, wa));
    owner_close(qa, wa);
    if (void_closes != voids + 1) fail($sformatf("%s: close of %0d.%0d not void", what, qa, wa));
    if (kind == 2) add(pb, n, MODE_SINGLE, P'(1) << qa, 2);

    repeat (30) step();
    if (kind != 2) begin
      if (holder[qa][wa] != pa * V + va) fail($sformatf("%s: model lost the owner", what));
      if (cur_id[pb][vb] != -1 || next_id[pb][vb] != -1) begin
        fail($sformatf("%s: %0d.%0d took output VC %0d.%0d from the next packet", what, pb, vb,
                       qa, wa));
      end
    end
    if (kind == 0 && (cur_id[pa][va] != id_next || cur_active[pa][va] != ports)) begin
      fail($sformatf("%s: %0d.%0d holds packet %0d with branches %b, expected %0d with %b", what,
                     pa, va, cur_id[pa][va], cur_active[pa][va], id_next, ports));
    end
    if (kind == 1 && (cur_id[pa][va] != id_first || cur_active[pa][va] != (P'(1) << qb) ||
                      next_id[pa][va] != id_next || next_branches[pa][va] != ports)) begin
      fail($sformatf("%s: %0d.%0d holds %0d on %b and %0d on %b", what, pa, va, cur_id[pa][va],
                     cur_active[pa][va], next_id[pa][va], next_branches[pa][va]));
    end

    out_stall    = '0;
    hold[pa][va] = 1'b0;
    run_until_idle(1000, what);

    // A next packet's lost branch is counted when it is taken up
    if (exp_cut[pa][va] != cuts_a || obs_cut[pa][va] != cuts_a) begin
      fail($sformatf("%s: %0d.%0d counted %0d lost branches, expected %0d", what, pa, va,
                     obs_cut[pa][va], cuts_a));
    end
    if (exp_cut[pb][vb] != cuts_b || obs_cut[pb][vb] != cuts_b) begin
      fail($sformatf("%s: the waiting packet of %0d.%0d lost a branch", what, pb, vb));
    end
    if (kind == 2) begin
      $display("%s: close of %0d.%0d void, %0d.%0d took it after the port came back", what, qa,
               wa, pb, vb);
    end else begin
      $display("%s: close of %0d.%0d void, packet %0d kept it, %0d.%0d waited", what, qa, wa,
               id_next, pb, vb);
    end
  endtask

  // Sink-stall close of <qc,wc> while the next packet of <pa,va> holds it,
  // landing while that packet waits or in the cycle of its promotion, alone,
  // with an abort of <pa,va> or with port qd down for a cycle. A packet of
  // port pb waits for <qc,wc> meanwhile.
  typedef enum {ALONE, WITH_ABORT, WITH_PORT_DOWN} close_with_e;

  // +next_close=NAME runs that case alone among these
  string next_close_only;

  task automatic case_next_close(string what, logic [P-1:0] cur_ports, logic [P-1:0] next_ports,
                                 bit at_promotion, close_with_e with_event);
    int           n;
    int           pa, va, pb, vb;
    int           qc, qd, wc;
    int           id_first;
    int           id_next;
    int           id_wait;
    int           cuts_a, spills_a, cuts_b, spills_b;
    int           exp_cuts;
    int           exp_spills;
    bit           cur_holds;
    bit           keeps;
    bit           landed;
    logic [P-1:0] cur_lose;
    logic [P-1:0] cur_left;
    logic [P-1:0] next_left;
    route_mode_e  cur_mode;
    route_mode_e  next_mode;
    if (next_close_only != "" && next_close_only != what) return;
    n  = 6;
    pa = 2;
    pb = 8;
    qc = 7;
    qd = 5;
    va = vc_of(pa, n);
    vb = vc_of(pb, n);
    wc = inv[qc][n];
    what = {"next close, ", what};
    cur_mode  = $onehot(cur_ports) ? MODE_SINGLE : MODE_MCAST;
    next_mode = $onehot(next_ports) ? MODE_SINGLE : MODE_MCAST;

    // Outcome by the close rule. The close is the current packet's while it
    // holds <qc,wc>, else it cuts that branch from the next packet. Every
    // packet that loses a branch is reported once, and one left with no
    // branch is spilled. In the done cycle the first packet loses nothing.
    cur_holds = !at_promotion && cur_ports[qc];
    cur_lose  = '0;
    next_left = next_ports;
    if (!at_promotion) begin
      if (cur_holds) cur_lose[qc] = 1'b1;
      if (with_event == WITH_ABORT) cur_lose = cur_ports;
      if (with_event == WITH_PORT_DOWN) cur_lose[qd] = cur_ports[qd];
    end
    cur_left = cur_ports & ~cur_lose;
    if (!cur_holds) next_left[qc] = 1'b0;
    if (with_event == WITH_PORT_DOWN) next_left[qd] = 1'b0;
    keeps      = cur_left[qc] || next_left[qc];
    exp_cuts   = int'(cur_lose != '0) + int'(next_left != next_ports);
    exp_spills = int'(cur_lose != '0 && cur_left == '0) + int'(next_left == '0);

    cuts_a   = exp_cut[pa][va];
    spills_a = obs_spill[pa][va];
    cuts_b   = exp_cut[pb][vb];
    spills_b = obs_spill[pb][vb];

    // Open packet and its next packet
    open_with_next(pa, va, cur_mode, cur_ports, next_mode, next_ports, what, id_first, id_next);
    id_wait = next_pkt_id;
    add(pb, n, MODE_SINGLE, P'(1) << qc, 2);
    repeat (10) step();
    if (pkt_done.exists(id_wait)) begin
      fail($sformatf("%s: %0d.%0d took output VC %0d.%0d from the next packet", what, pb, vb, qc,
                     wc));
    end

    // The close, in the done cycle or while the first packet is held
    if (at_promotion) begin
      landed       = 1'b0;
      hold[pa][va] = 1'b0;
      for (int i = 0; i < 40 && !landed; i++) begin
        step();
        landed = done_sent[pa][va] && cur_id[pa][va] == id_first;
      end
      hold[pa][va] = 1'b1;
      if (!landed) fail($sformatf("%s: tail of packet %0d not sent", what, id_first));
    end
    if (close[qc].valid || ovc_end[qc][wc]) begin
      fail($sformatf("%s: output VC %0d.%0d busy in the cycle of the close", what, qc, wc));
    end
    owner_close(qc, wc);
    if (with_event == WITH_ABORT) directed_abort(pa, va);
    if (with_event == WITH_PORT_DOWN) set_port(qd, 1'b0);
    step();
    if (with_event == WITH_PORT_DOWN) set_port(qd, 1'b1);

    // Connections and owner in the cycle after the close
    if (holder[qc][wc] != (keeps ? pa * V + va : -1)) begin
      fail($sformatf("%s: model holds output VC %0d.%0d by %0d", what, qc, wc, holder[qc][wc]));
    end
    if (u_dut.owner_q[qc][wc].valid != keeps) begin
      fail($sformatf("%s: owner register of %0d.%0d valid %0d, expected %0d", what, qc, wc,
                     u_dut.owner_q[qc][wc].valid, keeps));
    end
    if (at_promotion) begin
      if (cur_id[pa][va] != id_next || !conn[pa][va].valid ||
          conn[pa][va].branches != next_left || conn_next[pa][va].valid) begin
        fail($sformatf("%s: promoted connection %0d on %b with next %0d, expected packet %0d on %b",
                       what, conn[pa][va].valid, conn[pa][va].branches, conn_next[pa][va].valid,
                       id_next, next_left));
      end
    end else begin
      if (!conn_next[pa][va].valid || conn_next[pa][va].branches != next_left) begin
        fail($sformatf("%s: next connection %0d on %b, expected %b", what,
                       conn_next[pa][va].valid, conn_next[pa][va].branches, next_left));
      end
      if (cur_left != '0 && (!conn[pa][va].valid || conn[pa][va].branches != cur_left)) begin
        fail($sformatf("%s: connection %0d on %b, expected %b", what, conn[pa][va].valid,
                       conn[pa][va].branches, cur_left));
      end
    end

    // Port pb takes the output VC once nothing of <pa,va> holds it
    repeat (30) step();
    if (pkt_done.exists(id_wait) == keeps) begin
      fail($sformatf("%s: packet %0d of %0d.%0d %s output VC %0d.%0d", what, id_wait, pb, vb,
                     keeps ? "took" : "did not take", qc, wc));
    end

    // The next packet is taken up on the branches left
    hold[pa][va] = 1'b0;
    if (!at_promotion) begin
      for (int i = 0; i < 60 && cur_id[pa][va] != id_next; i++) step();
      if (cur_id[pa][va] != id_next || conn[pa][va].branches != next_left) begin
        fail($sformatf("%s: packet %0d taken up on %b, expected %b", what, id_next,
                       conn[pa][va].branches, next_left));
      end
    end
    run_until_idle(1000, what);

    if (exp_cut[pa][va] - cuts_a != exp_cuts || obs_cut[pa][va] - cuts_a != exp_cuts) begin
      fail($sformatf("%s: %0d.%0d reported %0d lost branches, model %0d, expected %0d", what, pa,
                     va, obs_cut[pa][va] - cuts_a, exp_cut[pa][va] - cuts_a, exp_cuts));
    end
    if (obs_spill[pa][va] - spills_a != exp_spills) begin
      fail($sformatf("%s: %0d.%0d spilled %0d times, expected %0d", what, pa, va,
                     obs_spill[pa][va] - spills_a, exp_spills));
    end
    if (exp_cut[pb][vb] != cuts_b || obs_cut[pb][vb] != cuts_b ||
        obs_spill[pb][vb] != spills_b) begin
      fail($sformatf("%s: the waiting packet of %0d.%0d lost a branch", what, pb, vb));
    end
    $display("%s: next packet %0d left on %b, %0d lost-branch reports, %0d spills", what,
             id_next, next_left, exp_cuts, exp_spills);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    np = P;
    if (!$value$plusargs("trace_p=%d", trace_p)) trace_p = -1;
    if (!$value$plusargs("trace_v=%d", trace_v)) trace_v = -1;
    if (!$value$plusargs("next_close=%s", next_close_only)) next_close_only = "";
    nv = V;

    for (int p = 0; p < np; p++) begin
      for (int v = 0; v < nv; v++) begin
        vn_of[p][v]   = (v + p) % V;
        inv[p][v]     = (v + 3 * p) % V;
        lk_busy[p][v] = 1'b0;
        hold[p][v]    = 1'b0;
        cur_id[p][v]  = -1;
        next_id[p][v] = -1;
        holder[p][v]  = -1;
        uses[p][v]    = 0;
        gar_ptr[p][v] = 0;
        exp_cut[p][v] = 0;
        obs_cut[p][v] = 0;
        obs_spill[p][v] = 0;
        expect_spill[p][v] = 1'b0;
        done_sent[p][v] = 1'b0;
        spill_run[p][v] = 0;
        cur_time[p][v]  = 0;
        next_time[p][v] = 0;
        end_next[p][v]  = 1'b0;
        active_start[p][v] = '0;
      end
      flush_left[p] = 0;
      for (int v = 0; v < nv; v++) begin
        lk_cycle[p][v]  = 0;
        lk_doomed[p][v] = 1'b0;
      end
      exp_route[p] = 0;
      obs_route[p] = 0;
    end
    // Live inverse table of the input VCs' VNs, even parity
    vn_inv = '0;
    for (int p = 0; p < np; p++) begin
      for (int v = 0; v < nv; v++) begin
        vn_inv[p][vn_of[p][v]].valid  = 1'b1;
        vn_inv[p][vn_of[p][v]].vc     = VC_W'(v);
        vn_inv[p][vn_of[p][v]].parity = ^{1'b1, VC_W'(v)};
      end
    end

    watch_p        = -1;
    watch_v        = -1;
    check_handover = 1'b0;
    watch_holds    = 1'b0;
    watch_due      = -1;
    fast_handovers = 0;
    random_faults  = 1'b0;
    end_abort_p    = -1;
    end_abort_v    = -1;
    second_close_q = -1;
    second_close_w = 0;
    second_closes  = 0;
    void_closes    = 0;
    next_closes    = 0;
    out_stall      = '0;
    ovc_end_last   = '0;
    cycle          = 0;
    errors         = 0;

    rst_n      = 1'b0;
    result     = '0;
    commit_cnt = '0;
    mcast_wait = MCAST_WAIT_W'(16);
    port_up    = '1;
    spilling   = '0;
    release_s7 = '0;
    done_s7    = '0;
    close      = '0;
    abort      = '0;
    eep_full   = '0;
    ovc_end    = '0;
    port_edge  = '1;
    flush      = '0;
    flushed    = 0;
    commits    = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    case_handover();
    case_gar();
    case_overlap();
    case_reservation_bound();
    case_commit_reservation();
    case_port_down();
    case_eep();
    case_flush();
    case_abort_at_end(4, 6, 1, MODE_SINGLE, 10'b0000100000, 1'b0);
    case_abort_at_end(4, 6, 1, MODE_SINGLE, 10'b0000100000, 1'b1);
    case_abort_at_end(2, 7, 3, MODE_MCAST, 10'b0011000000, 1'b0);
    case_abort_at_end(2, 7, 3, MODE_MCAST, 10'b0011000000, 1'b1);
    case_second_close(1'b1);
    case_second_close(1'b0);
    case_void_close(0);
    case_void_close(1);
    case_void_close(2);
    case_next_close("promotion, single",    10'b0000010000, 10'b0010000000, 1'b1, ALONE);
    case_next_close("promotion, multicast", 10'b0000010000, 10'b0010100000, 1'b1, ALONE);
    case_next_close("waiting, single",      10'b0000010000, 10'b0010000000, 1'b0, ALONE);
    case_next_close("waiting, multicast",   10'b0000010000, 10'b0010100000, 1'b0, ALONE);
    case_next_close("shared, multicast",    10'b0010010000, 10'b0010000000, 1'b0, ALONE);
    case_next_close("shared, single",       10'b0010000000, 10'b0010100000, 1'b0, ALONE);
    case_next_close("abort, waiting",       10'b0000010000, 10'b0010100000, 1'b0, WITH_ABORT);
    case_next_close("abort, promotion",     10'b0000010000, 10'b0010100000, 1'b1, WITH_ABORT);
    case_next_close("abort, shared",        10'b0010010000, 10'b0010000000, 1'b0, WITH_ABORT);
    case_next_close("port down, waiting",   10'b0000010000, 10'b0010100000, 1'b0, WITH_PORT_DOWN);
    case_next_close("port down, promotion", 10'b0000010000, 10'b0010100000, 1'b1, WITH_PORT_DOWN);
    case_random(3000);

    // Event counts drain one per port and cycle
    repeat (50) step();
    for (int p = 0; p < np; p++) begin
      if (obs_route[p] != exp_route[p]) begin
        fail($sformatf("port %0d: %0d routing errors counted, %0d expected", p, obs_route[p],
                       exp_route[p]));
      end
      for (int v = 0; v < nv; v++) begin
        if (obs_cut[p][v] != exp_cut[p][v]) begin
          fail($sformatf("%0d.%0d: %0d packets lost a branch, %0d expected", p, v, obs_cut[p][v],
                         exp_cut[p][v]));
        end
      end
    end

    $display("connected %0d, spilled %0d, flushed %0d, commits %0d, hand-overs %0d (%0d at the lookup result), cycles %0d",
             connected, spilled, flushed, commits, handovers, fast_handovers, cycle);
    $display("closes of an owed second word %0d, void closes of an owner's word %0d, closes of a next packet's branch %0d",
             second_closes, void_closes, next_closes);
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(WATCHDOG * 10);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
