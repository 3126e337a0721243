// ============================================================================
// grm_xsch_chk.sv : matcher slot, credit and commit invariants
// ============================================================================

module grm_xsch_chk
  import grm_pkg::*;
  import grm_sched_pkg::*;
(
    input logic                                                        clk,
    input logic                                                        rst_n,
    input fin_grant_t                                                  final_q    [NUM_PORTS],
    input logic          [NUM_PORTS-1:0]                               live,
    input in_grant_t                                                   first_d    [NUM_PORTS],
    input in_grant_t                                                   first_q    [NUM_PORTS],
    input fin_grant_t                                                  final_d    [NUM_PORTS],
    input req_rec_t                                                    rec_d      [NUM_PORTS] [NUM_VCS],
    input logic          [  NUM_VCS-1:0]                               first_hit_d[NUM_PORTS],
    input logic          [NUM_PORTS-1:0]                               pop_valid,
    input win_entry_t    [NUM_PORTS-1:0][  NUM_VCS-1:0][WIN_DEPTH-1:0] ibuf_xsch_win,
    input logic          [NUM_PORTS-1:0][NUM_BANKS-1:0]                ibuf_xsch_bank_veto,
    input logic          [NUM_PORTS-1:0][  NUM_VCS-1:0]                codec_xsch_credit,
    input logic          [NUM_PORTS-1:0][  NUM_VCS-1:0]                txp_xsch_credit_return,
    input logic          [NUM_PORTS-1:0]                               port_up,
    input conn_t         [NUM_PORTS-1:0][  NUM_VCS-1:0]                conn_xsch_conn,
    input conn_t         [NUM_PORTS-1:0][  NUM_VCS-1:0]                conn_xsch_next,
    input sink_close_t   [NUM_PORTS-1:0]                               tmo_xsch_close,
    input src_abort_t    [NUM_PORTS-1:0]                               tmo_xsch_abort,
    input rd_launch_t    [NUM_PORTS-1:0]                               xsch_ibuf_rd_s6,
    input rd_commit_t    [NUM_PORTS-1:0]                               xsch_ibuf_commit_s7,
    input release_t      [NUM_PORTS-1:0]                               xsch_conn_release_s7,
    input conn_done_t    [NUM_PORTS-1:0]                               xsch_conn_done_s7,
    input out_grant_t    [NUM_PORTS-1:0]                               xsch_xbar_grant_s7
);

  // Credits an output slot takes
  function automatic int unsigned slot_words(out_grant_t grant);
    if (!grant.valid) return 0;
    unique case (grant.kind)
      SLOT_WORD:   return (grant.del && grant.head && !grant.tail) ? 0 : 1;
      SLOT_SECOND: return 1;
      SLOT_EEP:    return 1;
      default:     return 0;
    endcase
  endfunction

  // ==========================================================================
  // Reference credit count per output VC
  // ==========================================================================
  // Counted from the codec's pulses, the returns and the slots sent, with no
  // knowledge of the matcher's look-ahead. A slot registered in cycle t was
  // charged against the count of cycle t-1, which the pulses of cycle t-1
  // had not yet reached.
  int model_credit[NUM_PORTS][NUM_VCS];
  int model_next  [NUM_PORTS][NUM_VCS];

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int w = 0; w < NUM_VCS; w++) begin
        model_next[j][w] = model_credit[j][w] + int'(codec_xsch_credit[j][w]) +
                           int'(txp_xsch_credit_return[j][w]);
        if (xsch_xbar_grant_s7[j].out_vc == VC_W'(w)) begin
          model_next[j][w] = model_next[j][w] - int'(slot_words(xsch_xbar_grant_s7[j]));
        end
        if (!port_up[j]) model_next[j][w] = 0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        for (int w = 0; w < NUM_VCS; w++) begin
          model_credit[j][w] <= 0;
        end
      end
    end else begin
      model_credit <= model_next;
    end
  end

  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_out
    for (genvar w = 0; w < NUM_VCS; w++) begin : g_vc
      a_credit :
      assert property (@(posedge clk) disable iff (!rst_n) model_credit[j][w] >= 0)
      else $error("grm_xsch: output VC (%0d,%0d) sent a word without a credit", j, w);
    end
  end

  // ==========================================================================
  // Owed EEPs against closed uses
  // ==========================================================================
  // Every EEP ends a use of its output VC that a sink close or an abort has
  // closed, so an output VC never sends more EEPs than it had uses closed
  // since its port came up. The uses are taken from the connections and the
  // slots sent, apart from the matcher's close terms. A use is a branch of an
  // input VC's current connection up to its tail slot, a branch of its next
  // connection, or a second word owed by a deleted tail up to its slot. A
  // close lands two cycles after the run that raised it, so a sink close
  // counts only when one input VC held a use of its output VC in its own
  // cycle and the cycle before, or when it meets an owed second word. An
  // abort counts on each branch of the current connection that is up and
  // has not sent its tail. A close of the owner's word and an abort in one
  // cycle close the owner's branch once, and a close that meets an owed
  // second word closes that word's packet besides, so an output VC can have
  // two uses closed in a cycle.
  localparam int unsigned IN_VCS = NUM_PORTS * NUM_VCS;

  logic [NUM_PORTS-1:0][NUM_VCS-1:0]                conn_valid_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]                done_seen_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] tail_sent;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] tail_sent_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][   IN_VCS-1:0] holders;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][   IN_VCS-1:0] holders_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]                second_open;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]                second_open_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]                second_closed;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]                owner_closed;
  int unsigned                                      use_closed[NUM_PORTS][NUM_VCS];
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]                eep_sent;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0]                err_eep_unbacked;
  int unsigned                                      closed_uses_q[NUM_PORTS][NUM_VCS];
  int unsigned                                      sent_eeps_q  [NUM_PORTS][NUM_VCS];

  // Tails sent by each current connection, which starts again after a done
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        logic fresh_conn;
        fresh_conn      = conn_xsch_conn[i][v].valid && (!conn_valid_q[i][v] || done_seen_q[i][v]);
        tail_sent[i][v] = conn_xsch_conn[i][v].valid && !fresh_conn ? tail_sent_q[i][v] : '0;
      end
    end
    for (int j = 0; j < NUM_PORTS; j++) begin
      out_grant_t slot;
      slot = xsch_xbar_grant_s7[j];
      if (slot.valid && slot.kind == SLOT_WORD && slot.tail) begin
        tail_sent[slot.in_port][slot.in_vc][j] = 1'b1;
      end
    end
  end

  // Input VCs holding a use of each output VC, and owed second words
  always_comb begin
    holders = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        conn_t cur;
        conn_t nxt;
        cur = conn_xsch_conn[i][v];
        nxt = conn_xsch_next[i][v];
        for (int j = 0; j < NUM_PORTS; j++) begin
          if (cur.valid && cur.branches[j] && !tail_sent[i][v][j]) begin
            holders[j][cur.out_vc[j]][i*NUM_VCS+v] = 1'b1;
          end
          if (nxt.valid && nxt.branches[j]) holders[j][nxt.out_vc[j]][i*NUM_VCS+v] = 1'b1;
        end
      end
    end
    for (int j = 0; j < NUM_PORTS; j++) begin
      out_grant_t slot;
      slot = xsch_xbar_grant_s7[j];
      for (int w = 0; w < NUM_VCS; w++) begin
        second_open[j][w] = second_open_q[j][w];
        eep_sent[j][w]    = slot.valid && slot.kind == SLOT_EEP && slot.out_vc == VC_W'(w);
        if (slot.valid && slot.out_vc == VC_W'(w)) begin
          if (slot.kind == SLOT_SECOND) second_open[j][w] = 1'b0;
          if (slot.kind == SLOT_WORD && word_second(slot.head, slot.tail, slot.tail_past0, slot.del))
          begin
            second_open[j][w] = 1'b1;
          end
        end
      end
    end
  end

  // Closes and aborts that end a use
  always_comb begin
    owner_closed  = '0;
    second_closed = '0;
    for (int j = 0; j < NUM_PORTS; j++) begin
      sink_close_t close;
      close = tmo_xsch_close[j];
      if (close.valid && port_up[j]) begin
        second_closed[j][close.out_vc] = second_open[j][close.out_vc];
        if (!close.second) begin
          owner_closed[j][close.out_vc] = (holders[j][close.out_vc] &
                                           holders_q[j][close.out_vc]) != '0;
        end
      end
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      conn_t cur;
      cur = conn_xsch_conn[i][tmo_xsch_abort[i].vc];
      if (tmo_xsch_abort[i].valid && cur.valid) begin
        for (int j = 0; j < NUM_PORTS; j++) begin
          if (cur.branches[j] && port_up[j] && !tail_sent[i][tmo_xsch_abort[i].vc][j]) begin
            owner_closed[j][cur.out_vc[j]] = 1'b1;
          end
        end
      end
    end
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int w = 0; w < NUM_VCS; w++) begin
        use_closed[j][w]       = int'(owner_closed[j][w]) + int'(second_closed[j][w]);
        err_eep_unbacked[j][w] = sent_eeps_q[j][w] + int'(eep_sent[j][w]) >
                                 closed_uses_q[j][w] + use_closed[j][w];
      end
    end
  end

  // The counts start again while the port is down, after the slot of the
  // cycle, which was granted while it was up
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conn_valid_q  <= '0;
      done_seen_q   <= '0;
      tail_sent_q   <= '0;
      holders_q     <= '0;
      second_open_q <= '0;
      for (int j = 0; j < NUM_PORTS; j++) begin
        for (int w = 0; w < NUM_VCS; w++) begin
          closed_uses_q[j][w] <= 0;
          sent_eeps_q[j][w]   <= 0;
        end
      end
    end else begin
      tail_sent_q <= tail_sent;
      holders_q   <= holders;
      done_seen_q <= '0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int v = 0; v < NUM_VCS; v++) conn_valid_q[i][v] <= conn_xsch_conn[i][v].valid;
        if (xsch_conn_done_s7[i].valid) done_seen_q[i][xsch_conn_done_s7[i].vc] <= 1'b1;
      end
      for (int j = 0; j < NUM_PORTS; j++) begin
        for (int w = 0; w < NUM_VCS; w++) begin
          if (!port_up[j]) begin
            closed_uses_q[j][w] <= 0;
            sent_eeps_q[j][w]   <= 0;
            second_open_q[j][w] <= 1'b0;
          end else begin
            closed_uses_q[j][w] <= closed_uses_q[j][w] + use_closed[j][w];
            sent_eeps_q[j][w]   <= sent_eeps_q[j][w] + int'(eep_sent[j][w]);
            second_open_q[j][w] <= second_open[j][w] && !second_closed[j][w];
          end
        end
      end
    end
  end

  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_eep
    for (genvar w = 0; w < NUM_VCS; w++) begin : g_vc
      a_eep_per_closed_use :
      assert property (@(posedge clk) disable iff (!rst_n) !err_eep_unbacked[j][w])
      else $error("grm_xsch: output VC (%0d,%0d) sent EEP %0d with %0d uses closed", j, w,
                  sent_eeps_q[j][w] + 1, closed_uses_q[j][w] + use_closed[j][w]);
    end
  end

  // ==========================================================================
  // Commits and reads
  // ==========================================================================
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] veto_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      veto_prev <= '0;
    end else begin
      veto_prev <= ibuf_xsch_bank_veto;
    end
  end

  // A flush empties the windows of its port, which is down meanwhile, and
  // the buffer drops the commits of the grants that were in flight
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in
    a_commit_word :
    assert property (@(posedge clk) disable iff (!rst_n)
        xsch_ibuf_commit_s7[i].valid && port_up[i] |->
        ibuf_xsch_win[i][xsch_ibuf_commit_s7[i].vc][0].valid)
    else $error("grm_xsch: port %0d commits VC %0d with an empty window", i,
                xsch_ibuf_commit_s7[i].vc);

    // The veto is sampled with the requests, so only the read launched at
    // the end of its first cycle may still use the bank
    a_veto :
    assert property (@(posedge clk) disable iff (!rst_n)
        xsch_ibuf_rd_s6[i].valid |->
        !(ibuf_xsch_bank_veto[i][xsch_ibuf_rd_s6[i].addr[0]] &&
          veto_prev[i][xsch_ibuf_rd_s6[i].addr[0]]))
    else $error("grm_xsch: port %0d reads a bank vetoed for two cycles", i);

    a_pop_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
        pop_valid[i] |-> first_d[i].valid && first_d[i].pop_only && first_d[i].outs == '0)
    else $error("grm_xsch: port %0d pop of a closed word carries outputs", i);

    // Commit cancellation: a grant cancelled by a cut in its commit cycle
    // takes every later grant of its input VC in flight with it
    a_cancel_later_final :
    assert property (@(posedge clk) disable iff (!rst_n)
        final_q[i].grant.valid && !final_q[i].grant.killed && !live[i] &&
        final_d[i].grant.valid && final_d[i].grant.vc == final_q[i].grant.vc |->
        final_d[i].grant.killed)
    else $error("grm_xsch: port %0d VC %0d keeps a grant behind one cancelled at commit", i,
                final_q[i].grant.vc);

    a_cancel_later_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        final_q[i].grant.valid && !final_q[i].grant.killed && !live[i] &&
        first_d[i].valid && first_d[i].vc == final_q[i].grant.vc |->
        !first_hit_d[i][final_q[i].grant.vc])
    else $error("grm_xsch: port %0d VC %0d forms a grant behind one cancelled at commit", i,
                final_q[i].grant.vc);

    a_done_tail :
    assert property (@(posedge clk) disable iff (!rst_n)
        xsch_conn_done_s7[i].valid |-> $past(xsch_ibuf_commit_s7[i].valid) &&
                                       $past(xsch_ibuf_commit_s7[i].vc) == xsch_conn_done_s7[i].vc)
    else $error("grm_xsch: port %0d done without the commit of its tail", i);
  end

  // ==========================================================================
  // Early requests
  // ==========================================================================
  // Only a VC of one branch whose next two words are body words asks while
  // its previous request may still win
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_early
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      a_early_body :
      assert property (@(posedge clk) disable iff (!rst_n)
          rec_d[i][v].early && rec_d[i][v].req != '0 |->
          $onehot(rec_d[i][v].req) && !rec_d[i][v].head && !rec_d[i][v].tail)
      else $error("grm_xsch: port %0d VC %0d asks early for a head, a tail or a multicast", i, v);
    end
  end

  // ==========================================================================
  // Slots
  // ==========================================================================
  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_slot
    a_release_tail :
    assert property (@(posedge clk) disable iff (!rst_n)
        xsch_conn_release_s7[j].valid |-> xsch_xbar_grant_s7[j].valid &&
                                          xsch_xbar_grant_s7[j].kind == SLOT_WORD &&
                                          xsch_xbar_grant_s7[j].tail &&
                                          xsch_xbar_grant_s7[j].out_vc ==
                                          xsch_conn_release_s7[j].out_vc)
    else $error("grm_xsch: output %0d released without its tail", j);

    a_slot_port_up :
    assert property (@(posedge clk) disable iff (!rst_n)
        xsch_xbar_grant_s7[j].valid |-> $past(port_up[j]))
    else $error("grm_xsch: output %0d granted while down", j);
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================
  // A close that meets a grant of its output VC in flight, a close right
  // after a tail has gone, an owed EEP paid, a pop of a word whose last owed
  // branch was closed, and grants of the second iteration per port and VC
  logic [NUM_PORTS-1:0] from_second_q;
  logic [NUM_PORTS-1:0] early_behind;
  logic [NUM_PORTS-1:0] early_behind_q;

  // An iteration 2 grant whose VC asks early in the same cycle
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      early_behind[i] = !first_q[i].valid && final_d[i].grant.valid &&
                        rec_d[i][final_d[i].grant.vc].early &&
                        rec_d[i][final_d[i].grant.vc].req != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      from_second_q  <= '0;
      early_behind_q <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        from_second_q[i]  <= !first_q[i].valid && final_d[i].grant.valid;
        early_behind_q[i] <= early_behind[i];
      end
    end
  end

  // A cut meets the iteration 2 grant of a VC with an early request behind
  // it, as the grant is formed or at its commit, an early grant is
  // cancelled at its commit, and an early grant takes the word after the
  // iteration 2 grant of its VC
  logic [NUM_PORTS-1:0] cover_early_cut;
  logic [NUM_PORTS-1:0] cover_early_cancel;
  logic [NUM_PORTS-1:0] cover_early_next;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      cover_early_cut[i]      = (early_behind[i] && final_d[i].grant.killed) ||
                                (early_behind_q[i] && final_q[i].grant.valid &&
                                 !final_q[i].grant.killed && !live[i]);
      cover_early_cancel[i]   = final_q[i].grant.valid && final_q[i].early && !live[i];
      cover_early_next[i]     = final_d[i].grant.valid && final_d[i].early &&
                                final_q[i].grant.valid && !final_q[i].grant.killed &&
                                final_q[i].grant.vc == final_d[i].grant.vc;
    end
  end

  logic [NUM_PORTS-1:0] cover_close_with_tail;
  logic [NUM_PORTS-1:0] cover_close_after_tail;
  logic [NUM_PORTS-1:0] cover_eep_paid;
  logic [NUM_PORTS-1:0] cover_second_port;
  logic [  NUM_VCS-1:0] cover_second_vc;

  always_comb begin
    cover_second_vc = '0;
    for (int j = 0; j < NUM_PORTS; j++) begin
      cover_close_with_tail[j] = 1'b0;
      cover_second_port[j]     = 1'b0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (final_q[i].grant.valid && final_q[i].grant.outs[j] && final_q[i].tail &&
            tmo_xsch_close[j].valid && final_q[i].out_vc[j] == tmo_xsch_close[j].out_vc) begin
          cover_close_with_tail[j] = 1'b1;
        end
      end
      cover_close_after_tail[j] = tmo_xsch_close[j].valid && xsch_xbar_grant_s7[j].valid &&
                                  xsch_xbar_grant_s7[j].kind == SLOT_WORD &&
                                  xsch_xbar_grant_s7[j].tail &&
                                  xsch_xbar_grant_s7[j].out_vc == tmo_xsch_close[j].out_vc;
      cover_eep_paid[j] = xsch_xbar_grant_s7[j].valid && xsch_xbar_grant_s7[j].kind == SLOT_EEP;
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (live[i] && !final_q[i].grant.pop_only) begin
        for (int j = 0; j < NUM_PORTS; j++) begin
          if (final_q[i].grant.outs[j] && from_second_q[i]) begin
            cover_second_port[j] = 1'b1;
            cover_second_vc[final_q[i].out_vc[j]] = 1'b1;
          end
        end
      end
    end
  end

  c_close_with_tail :
  cover property (@(posedge clk) disable iff (!rst_n) cover_close_with_tail != '0);
  c_close_after_tail :
  cover property (@(posedge clk) disable iff (!rst_n) cover_close_after_tail != '0);
  c_eep_granted :
  cover property (@(posedge clk) disable iff (!rst_n) cover_eep_paid != '0);
  c_closed_word_pop :
  cover property (@(posedge clk) disable iff (!rst_n) pop_valid != '0);
  c_cut_meets_pending_grant :
  cover property (@(posedge clk) disable iff (!rst_n) cover_early_cut != '0);
  c_early_grant_cancelled :
  cover property (@(posedge clk) disable iff (!rst_n) cover_early_cancel != '0);
  c_early_grant_next_word :
  cover property (@(posedge clk) disable iff (!rst_n) cover_early_next != '0);

  // The cover points of a generate loop are merged into one by the simulator,
  // so every port and every VC index of the full build has a point of its own
  if (NUM_PORTS == 10 && NUM_VCS == 8) begin : g_cover_full
    c_second_iteration_port0 :
    cover property (@(posedge clk) disable iff (!rst_n) cover_second_port[0]);
    c_second_iteration_port1 :
    cover property (@(posedge clk) disable iff (!rst_n) cover_second_port[1]);
    c_second_iteration_port2 :
    cover property (@(posedge clk) disable iff (!rst_n) cover_second_port[2]);
    c_second_iteration_port3 :
    cover property (@(posedge clk) disable iff (!rst_n) cover_second_port[3]);
    c_second_iteration_port4 :
    cover property (@(posedge clk) disable iff (!rst_n) cover_second_port[4]);
    c_second_iteration_port5 :
    cover property (@(posedge clk) disable iff (!rst_n) cover_second_port[5]);
    c_second_iteration_port6 :
    cover property (@(posedge clk) disable iff (!rst_n) cover_second_port[6]);
    c_second_iteration_port7 :
    cover property (@(posedge clk) disable iff (!rst_n) cover_second_port[7]);
    c_second_iteration_port8 :
    cover property (@(posedge clk) disable iff (!rst_n) cover_second_port[8]);
    c_second_iteration_port9 :
    cover property (@(posedge clk) disable iff (!rst_n) cover_second_port[9]);
    c_second_iteration_vc0 :
    cover property (@(posedge clk) disable iff (!rst_n) cover_second_vc[0]);
    c_second_iteration_vc1 :
    cover property (@(posedge clk) disable iff (!rst_n) cover_second_vc[1]);
    c_second_iteration_vc2 :
    cover property (@(posedge clk) disable iff (!rst_n) cover_second_vc[2]);
    c_second_iteration_vc3 :
    cover property (@(posedge clk) disable iff (!rst_n) cover_second_vc[3]);
    c_second_iteration_vc4 :
    cover property (@(posedge clk) disable iff (!rst_n) cover_second_vc[4]);
    c_second_iteration_vc5 :
    cover property (@(posedge clk) disable iff (!rst_n) cover_second_vc[5]);
    c_second_iteration_vc6 :
    cover property (@(posedge clk) disable iff (!rst_n) cover_second_vc[6]);
    c_second_iteration_vc7 :
    cover property (@(posedge clk) disable iff (!rst_n) cover_second_vc[7]);
  end

endmodule
