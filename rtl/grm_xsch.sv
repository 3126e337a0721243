// ============================================================================
// grm_xsch.sv : pipelined two-iteration crossbar matcher
// ============================================================================

module grm_xsch
  import grm_pkg::*;
  import grm_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input conn_t         [NUM_PORTS-1:0][  NUM_VCS-1:0]                conn_xsch_conn,
    input conn_t         [NUM_PORTS-1:0][  NUM_VCS-1:0]                conn_xsch_next,
    input win_entry_t    [NUM_PORTS-1:0][  NUM_VCS-1:0][WIN_DEPTH-1:0] ibuf_xsch_win,
    input logic          [NUM_PORTS-1:0][  NUM_VCS-1:0]                ibuf_xsch_more,
    input logic          [NUM_PORTS-1:0][NUM_BANKS-1:0]                ibuf_xsch_bank_veto,
    input logic          [NUM_PORTS-1:0][  NUM_VCS-1:0]                codec_xsch_credit,
    input logic          [NUM_PORTS-1:0][  NUM_VCS-1:0]                txp_xsch_credit_return,
    input logic          [NUM_PORTS-1:0]                               port_up,
    input sink_close_t   [NUM_PORTS-1:0]                               tmo_xsch_close,
    input src_abort_t    [NUM_PORTS-1:0]                               tmo_xsch_abort,

    output rd_launch_t [NUM_PORTS-1:0]              xsch_ibuf_rd_s6,
    output rd_commit_t [NUM_PORTS-1:0]              xsch_ibuf_commit_s7,
    output release_t   [NUM_PORTS-1:0]              xsch_conn_release_s7,
    output conn_done_t [NUM_PORTS-1:0]              xsch_conn_done_s7,
    output logic       [NUM_PORTS-1:0][NUM_VCS-1:0] xsch_conn_eep_full,
    output logic       [NUM_PORTS-1:0][NUM_VCS-1:0] xsch_conn_ovc_end,
    output out_grant_t [NUM_PORTS-1:0]              xsch_xbar_grant_s7,
    output logic       [NUM_PORTS-1:0][NUM_VCS-1:0] xsch_tmo_src_run,
    output logic       [NUM_PORTS-1:0][NUM_VCS-1:0] xsch_tmo_sink_run,
    output logic       [NUM_PORTS-1:0][NUM_VCS-1:0] xsch_tmo_sink_second
);

  // ==========================================================================
  // State
  // ==========================================================================
  // served: branches that already have window entry 0 of the input VC
  // open: the current packet's head has been committed
  logic       [NUM_PORTS-1:0] served_q  [NUM_PORTS] [NUM_VCS];
  logic       [NUM_PORTS-1:0] served_d  [NUM_PORTS] [NUM_VCS];
  logic       [  NUM_VCS-1:0] open_q    [NUM_PORTS];
  logic       [  NUM_VCS-1:0] open_d    [NUM_PORTS];
  logic       [  NUM_VCS-1:0] vc_prio_q [NUM_PORTS];
  logic       [  NUM_VCS-1:0] vc_prio_d [NUM_PORTS];
  logic       [NUM_PORTS-1:0] out_prio_q[NUM_PORTS];
  logic       [NUM_PORTS-1:0] out_prio_d[NUM_PORTS];

  // Requests of the last match, its first iteration and its final grants
  req_rec_t                   rec_q     [NUM_PORTS] [NUM_VCS];
  req_rec_t                   rec_d     [NUM_PORTS] [NUM_VCS];
  req_rec_t                   rec_new   [NUM_PORTS] [NUM_VCS];
  in_grant_t                  first_q   [NUM_PORTS];
  in_grant_t                  first_d   [NUM_PORTS];
  fin_grant_t                 final_q   [NUM_PORTS];
  fin_grant_t                 final_d   [NUM_PORTS];
  pay_t                       pay_first_q[NUM_PORTS];
  pay_t                       pay_first_d[NUM_PORTS];
  pay_t                       pay_final_q[NUM_PORTS];
  pay_t                       pay_final_d[NUM_PORTS];

  // The same grants by VC: the grant stands, and it is the word's last
  // delivery. The requests read these instead of decoding the VC.
  logic       [  NUM_VCS-1:0] first_hit_q [NUM_PORTS];
  logic       [  NUM_VCS-1:0] first_hit_d [NUM_PORTS];
  logic       [  NUM_VCS-1:0] first_word_q[NUM_PORTS];
  logic       [  NUM_VCS-1:0] first_word_d[NUM_PORTS];
  logic       [  NUM_VCS-1:0] final_hit_q [NUM_PORTS];
  logic       [  NUM_VCS-1:0] final_hit_d [NUM_PORTS];
  logic       [  NUM_VCS-1:0] final_word_q[NUM_PORTS];
  logic       [  NUM_VCS-1:0] final_word_d[NUM_PORTS];

  // Commit results
  out_grant_t                 grant_d   [NUM_PORTS];
  release_t                   release_d [NUM_PORTS];
  conn_done_t                 done_d    [NUM_PORTS];
  logic       [  NUM_VCS-1:0] done_vc   [NUM_PORTS];

  // Unpacked copies of the inputs
  conn_t                      conn      [NUM_PORTS] [NUM_VCS];
  conn_t                      next      [NUM_PORTS] [NUM_VCS];
  win_entry_t [WIN_DEPTH-1:0] win       [NUM_PORTS] [NUM_VCS];

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        conn[i][v] = conn_xsch_conn[i][v];
        next[i][v] = conn_xsch_next[i][v];
        win[i][v]  = ibuf_xsch_win[i][v];
      end
    end
  end

  // ==========================================================================
  // Kills
  // ==========================================================================
  // A close, a source abort or a port going down cuts the grants in flight
  // that it meets. Every later grant of an input VC was formed on the
  // assumption that its earlier grants stand, so a hit kills the grant and
  // all later grants of its VC, and the requests that follow start again
  // from the committed state. A sink close kills whatever the matcher has in
  // flight on its whole port, which costs a few slots in a rare event.
  logic [NUM_PORTS-1:0] port_hit;
  logic [NUM_PORTS-1:0] port_hit_prev_q;
  logic [  NUM_VCS-1:0] kill_final[NUM_PORTS];
  logic [  NUM_VCS-1:0] kill_vc  [NUM_PORTS];
  logic [  NUM_VCS-1:0] kill_prev_q[NUM_PORTS];

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      port_hit[j] = tmo_xsch_close[j].valid || !port_up[j];
    end
  end

  // ==========================================================================
  // Credits and owed words
  // ==========================================================================
  logic       [  NUM_VCS-1:0] ovc_ge1       [NUM_PORTS];
  logic       [  NUM_VCS-1:0] ovc_ge2       [NUM_PORTS];
  logic       [  NUM_VCS-1:0] ovc_ge3       [NUM_PORTS];
  logic       [  NUM_VCS-1:0] ovc_owed      [NUM_PORTS];
  logic       [  NUM_VCS-1:0] second_starved[NUM_PORTS];
  logic       [  NUM_VCS-1:0] eep_full      [NUM_PORTS];
  pay_t                       pay_new       [NUM_PORTS];
  logic       [NUM_PORTS-1:0] charge_valid;
  logic       [     VC_W-1:0] charge_vc     [NUM_PORTS];
  logic       [NUM_PORTS-1:0] second_valid;
  logic       [     VC_W-1:0] second_vc     [NUM_PORTS];
  logic       [NUM_PORTS-1:0] paid_valid;
  logic       [  NUM_VCS-1:0] owner_closed  [NUM_PORTS];
  logic       [  NUM_VCS-1:0] sink_close    [NUM_PORTS];
  logic       [  NUM_VCS-1:0] sink_second_d [NUM_PORTS];
  logic       [  NUM_VCS-1:0] abort_end     [NUM_PORTS];

  // Output VCs whose owner's use, or whose owed second word, ended in this
  // cycle and in the last one
  logic       [  NUM_VCS-1:0] owner_end_d   [NUM_PORTS];
  logic       [  NUM_VCS-1:0] owner_end_q   [NUM_PORTS];
  logic       [  NUM_VCS-1:0] second_end_d  [NUM_PORTS];
  logic       [  NUM_VCS-1:0] second_end_q  [NUM_PORTS];

  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_credit
    grm_xsch_credit u_credit (
        .clk           (clk),
        .rst_n         (rst_n),
        .port_up       (port_up[j]),
        .codec_credit  (codec_xsch_credit[j]),
        .credit_return (txp_xsch_credit_return[j]),
        .charge_valid  (charge_valid[j]),
        .charge_vc     (charge_vc[j]),
        .second_valid  (second_valid[j]),
        .second_vc     (second_vc[j]),
        .paid_valid    (paid_valid[j]),
        .paid_second   (pay_final_q[j].second),
        .paid_vc       (pay_final_q[j].out_vc),
        .owner_closed  (owner_closed[j]),
        .sink_close_vc (sink_close[j]),
        .ovc_ge1       (ovc_ge1[j]),
        .ovc_ge2       (ovc_ge2[j]),
        .ovc_ge3       (ovc_ge3[j]),
        .ovc_owed      (ovc_owed[j]),
        .second_starved(second_starved[j]),
        .eep_full      (eep_full[j]),
        .pay           (pay_new[j])
    );
  end

  // Closes owe one EEP for each packet that they end on an output VC. A sink
  // close of the owner's word or an abort ends the owner's packet, and a sink
  // close that drops an owed second word ends that word's packet. Both can
  // meet in one cycle, so an output VC can owe two EEPs more in a cycle. An
  // abort reaches every branch of the input VC's packet that is still up.
  // The abort term of each output VC is reduced as a tree, because it
  // gathers over every input port. In the cycle of its VC's done the
  // connection still names the packet that has just ended, whose branches
  // are all released, so an abort then owes nothing. A flush aborts its VCs
  // in turn and can land there. Likewise a branch whose tail was committed
  // in the cycle before is still named by the connection, and an abort owes
  // nothing on it.
  //
  // A sink close of an owed second word ends only the packet of that word,
  // which has released the output VC already, so it leaves the owner alone.
  // The word stops running the timer in the cycle of its close.
  //
  // A close lands two cycles after the run that raised it was formed. When
  // what it would close ended in the cycle before it lands, by a tail, an
  // abort, a flush, a close, a port going down or the payment of the second
  // word, the close is void: it owes nothing, drops nothing and ends no use.
  // An end in the close's own cycle is the same branch closed once. An end
  // two or more cycles before it leaves no run to raise it, because the run
  // formed in the cycle of an end is dropped below.
  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_close
    for (genvar w = 0; w < NUM_VCS; w++) begin : g_vc
      logic [NUM_PORTS-1:0] aborts;
      logic                 second_close;
      logic                 void_close;

      always_comb begin
        for (int i = 0; i < NUM_PORTS; i++) begin
          // verilator lint_off UNUSEDSIGNAL
          conn_t aborted;
          // verilator lint_on UNUSEDSIGNAL
          aborted   = conn[i][tmo_xsch_abort[i].vc];
          aborts[i] = (tmo_xsch_abort[i].valid && !done_vc[i][tmo_xsch_abort[i].vc]) &&
                      aborted.valid && aborted.branches[j] && aborted.out_vc[j] == VC_W'(w);
        end
      end

      assign void_close          = tmo_xsch_close[j].second ? second_end_q[j][w] :
                                                              owner_end_q[j][w];
      assign sink_close[j][w]    = (tmo_xsch_close[j].valid && tmo_xsch_close[j].out_vc == VC_W'(w)) &&
                                   !void_close;
      assign second_close        = sink_close[j][w] && tmo_xsch_close[j].second;
      assign abort_end[j][w]     = (port_up[j] && aborts != '0) && !owner_end_q[j][w];
      assign owner_closed[j][w]  = (sink_close[j][w] && !tmo_xsch_close[j].second) ||
                                   abort_end[j][w];
      assign sink_second_d[j][w] = second_starved[j][w] && !second_close;
    end
  end

  // ==========================================================================
  // Stage 5: requests and iteration 1
  // ==========================================================================
  // An owed word that can be paid takes its port's slot ahead of the inputs
  logic [NUM_PORTS-1:0] pay_block;

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      pay_block[j] = pay_new[j].valid;
    end
  end

  // Outputs taken by iteration 1 of the last match, which its second
  // iteration, running now, cannot grant
  logic [NUM_PORTS-1:0] out_taken;

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      logic [NUM_PORTS-1:0] column;
      for (int i = 0; i < NUM_PORTS; i++) column[i] = first_q[i].outs[j];
      out_taken[j] = pay_first_q[j].valid || column != '0;
    end
  end

  logic [NUM_PORTS-1:0] req      [NUM_PORTS][NUM_VCS];
  logic [NUM_PORTS-1:0] owed     [NUM_PORTS][NUM_VCS];
  logic [NUM_PORTS-1:0] pop_valid;
  logic [     VC_W-1:0] pop_vc   [NUM_PORTS];
  logic [  NUM_VCS-1:0] starved  [NUM_PORTS][NUM_PORTS];
  logic [  NUM_VCS-1:0] src_run  [NUM_PORTS];

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_req
    grm_xsch_req u_req (
        .cur        (conn[i]),
        .next       (next[i]),
        .win        (win[i]),
        .more       (ibuf_xsch_more[i]),
        .served     (served_q[i]),
        .open       (open_q[i]),
        .done       (done_vc[i]),
        .first      (first_q[i]),
        .final_grant(final_q[i]),
        .prev_rec   (rec_q[i]),
        .first_hit  (first_hit_q[i]),
        .first_word (first_word_q[i]),
        .final_hit  (final_hit_q[i]),
        .final_word (final_word_q[i]),
        .port_up    (port_up),
        .ovc_ge1    (ovc_ge1),
        .ovc_ge2    (ovc_ge2),
        .ovc_ge3    (ovc_ge3),
        .ovc_owed   (ovc_owed),
        .bank_veto  (ibuf_xsch_bank_veto[i]),
        .out_block  (pay_block),
        .rec        (rec_new[i]),
        .pop_valid  (pop_valid[i]),
        .pop_vc     (pop_vc[i]),
        .starved    (starved[i]),
        .src_run    (src_run[i])
    );
  end

  // A pop takes its input's slot. It is applied to the requests as they
  // are registered, and iteration 1 holds the popping input back instead of
  // every request of its port, which keeps the pop off the request path.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        rec_d[i][v]     = rec_new[i][v];
        rec_d[i][v].req = pop_valid[i] ? '0 : rec_new[i][v].req;
        req[i][v]       = rec_new[i][v].req;
        owed[i][v]      = rec_new[i][v].owed;
      end
    end
  end

  // Pointers move on first-iteration accepts only. The registers hold them
  // before the accepts of the last match, which are applied here from
  // first_q, so the update stays off the end of the iteration.
  logic [NUM_VCS-1:0] vc_prio[NUM_PORTS];
  logic [NUM_PORTS-1:0] out_prio[NUM_PORTS];

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      logic [NUM_VCS-1:0] accepted;
      logic [NUM_VCS-1:0] above;
      accepted = '0;
      accepted[first_q[i].vc] = first_q[i].valid && !first_q[i].pop_only;
      above = '0;
      for (int v = 1; v < NUM_VCS; v++) above[v] = above[v-1] | accepted[v-1];
      vc_prio[i] = accepted != '0 ? above : vc_prio_q[i];
    end
    for (int j = 0; j < NUM_PORTS; j++) begin
      logic [NUM_PORTS-1:0] won;
      logic [NUM_PORTS-1:0] above;
      for (int i = 0; i < NUM_PORTS; i++) won[i] = first_q[i].outs[j];
      above = '0;
      for (int i = 1; i < NUM_PORTS; i++) above[i] = above[i-1] | won[i-1];
      out_prio[j] = won != '0 ? above : out_prio_q[j];
    end
    vc_prio_d  = vc_prio;
    out_prio_d = out_prio;
  end

  in_match_t            match1   [NUM_PORTS];
  logic [  NUM_VCS-1:0] acc1     [NUM_PORTS];
  logic [  NUM_VCS-1:0] last1_vc [NUM_PORTS];
  logic [  NUM_VCS-1:0] cut1_vc  [NUM_PORTS];
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_PORTS-1:0] won1     [NUM_PORTS];
  logic [NUM_PORTS-1:0] last1;
  logic [NUM_PORTS-1:0] cut1;
  // verilator lint_on UNUSEDSIGNAL

  grm_xsch_iter u_iter1 (
      .req     (req),
      .hold    (pop_valid),
      .vc_prio (vc_prio),
      .out_prio(out_prio),
      .owed    (owed),
      .cut_out (port_hit),
      .cut_vc  (kill_vc),
      .in_match(match1),
      .cut     (cut1),
      .vc_acc  (acc1),
      .vc_last (last1_vc),
      .vc_cut  (cut1_vc),
      .out_won (won1),
      .last    (last1)
  );

  // A hit of a grant in flight kills it and every later grant of its VC.
  // The requests left over for iteration 2 were formed in the same cycle, so
  // a VC killed now, and a branch cut now, are also kept from winning there.
  // The grant being formed is killed with its VC or by its own hit.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      kill_final[i] = '0;
      if (tmo_xsch_abort[i].valid) begin
        kill_final[i][tmo_xsch_abort[i].vc] = 1'b1;
      end
      if (final_q[i].grant.valid && (final_q[i].grant.outs & port_hit) != '0) begin
        kill_final[i][final_q[i].grant.vc] = 1'b1;
      end
      kill_vc[i] = kill_final[i];
      if (first_q[i].valid && (first_q[i].outs & port_hit) != '0) begin
        kill_vc[i][first_q[i].vc] = 1'b1;
      end
    end
  end

  // A pop takes an input with no request, so its fields and the match's
  // are merged by OR. Whether the grant stands and is the word's last
  // travels by VC in first_hit_q and first_word_q, and killed stays clear.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      first_d[i]          = '0;
      first_d[i].valid    = pop_valid[i] || match1[i].valid;
      first_d[i].pop_only = pop_valid[i];
      first_d[i].vc       = match1[i].vc | (pop_valid[i] ? pop_vc[i] : '0);
      first_d[i].outs     = match1[i].outs;
      first_d[i].last     = pop_valid[i];
    end
    for (int j = 0; j < NUM_PORTS; j++) begin
      pay_first_d[j]        = pay_new[j];
      pay_first_d[j].killed = port_hit[j];
    end
  end

  // A pop takes the slot of an input with no request, so it and the accept
  // never meet
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        logic popped;
        popped             = pop_valid[i] && pop_vc[i] == VC_W'(v) && !kill_vc[i][v];
        first_hit_d[i][v]  = popped || (acc1[i][v] && !cut1_vc[i][v]);
        first_word_d[i][v] = popped || ((acc1[i][v] && last1_vc[i][v]) && !cut1_vc[i][v]);
      end
    end
  end

  // ==========================================================================
  // Stage 6: iteration 2 and read launch
  // ==========================================================================
  // Inputs and outputs that iteration 1 left free match among the requests
  // left over, which were formed with the same view of the grants in flight
  logic [NUM_PORTS-1:0] req2     [NUM_PORTS][NUM_VCS];
  logic [NUM_PORTS-1:0] owed2    [NUM_PORTS][NUM_VCS];

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        req2[i][v]  = first_q[i].valid ? '0 : rec_q[i][v].req & ~out_taken;
        owed2[i][v] = rec_q[i][v].owed;
      end
    end
  end

  in_match_t            match2   [NUM_PORTS];
  logic [  NUM_VCS-1:0] acc2     [NUM_PORTS];
  logic [  NUM_VCS-1:0] last2_vc [NUM_PORTS];
  logic [  NUM_VCS-1:0] cut2_vc  [NUM_PORTS];
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_PORTS-1:0] won2     [NUM_PORTS];
  // verilator lint_on UNUSEDSIGNAL
  logic [NUM_PORTS-1:0] last2;
  logic [NUM_PORTS-1:0] cut2;
  logic [NUM_PORTS-1:0] port_hit2;
  logic [  NUM_VCS-1:0] kill_vc2 [NUM_PORTS];

  // A grant of iteration 2 was requested a cycle ago, so the cuts of that
  // cycle reach it as well
  always_comb begin
    port_hit2 = port_hit | port_hit_prev_q;
    for (int i = 0; i < NUM_PORTS; i++) begin
      kill_vc2[i] = kill_vc[i] | kill_prev_q[i];
    end
  end

  grm_xsch_iter u_iter2 (
      .req     (req2),
      .hold    ('0),
      .vc_prio (vc_prio),
      .out_prio(out_prio),
      .owed    (owed2),
      .cut_out (port_hit2),
      .cut_vc  (kill_vc2),
      .in_match(match2),
      .cut     (cut2),
      .vc_acc  (acc2),
      .vc_last (last2_vc),
      .vc_cut  (cut2_vc),
      .out_won (won2),
      .last    (last2)
  );

  // An early record reads its second address when the grant registered a
  // cycle ago, which its request could not yet see, took the VC's next word.
  // Such a grant can only come from iteration 2, because an early request
  // is made only by a VC whose input won nothing in iteration 1.
  req_rec_t rec_sel[NUM_PORTS][NUM_VCS];

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        rec_sel[i][v] = rec_q[i][v];
        if (rec_q[i][v].early && final_hit_q[i][v]) rec_sel[i][v].addr = rec_q[i][v].addr_next;
      end
    end
  end

  // The record of an iteration 2 grant is selected by its one-hot accept
  req_rec_t rec2[NUM_PORTS];

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_rec2
    for (genvar b = 0; b < $bits(req_rec_t); b++) begin : g_bit
      logic [NUM_VCS-1:0] column;
      for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
        assign column[v] = rec_sel[i][v][b];
      end
      assign rec2[i][b] = (acc2[i] & column) != '0;
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      in_grant_t grant;
      // The request and owed sets of the winning record were used by the
      // iterations already
      // verilator lint_off UNUSEDSIGNAL
      req_rec_t  rec;
      // verilator lint_on UNUSEDSIGNAL

      if (first_q[i].valid) begin
        grant        = first_q[i];
        grant.killed = first_hit_q[i] == '0 || kill_vc[i][first_q[i].vc];
        grant.last   = first_word_q[i] != '0;
        rec          = rec_sel[i][first_q[i].vc];
      end else begin
        grant          = '0;
        grant.valid    = match2[i].valid;
        grant.vc       = match2[i].vc;
        grant.outs     = match2[i].outs;
        grant.last     = last2[i];
        grant.killed   = cut2[i];
        rec            = rec2[i];
      end

      final_d[i].grant      = grant;
      final_d[i].early      = rec.early && grant.valid;
      final_d[i].head       = rec.head;
      final_d[i].tail       = rec.tail;
      final_d[i].tail_past0 = rec.tail_past0;
      final_d[i].chg        = rec.chg & grant.outs;
      final_d[i].sec        = rec.sec & grant.outs;
      final_d[i].out_vc     = rec.out_vc;
      final_d[i].del        = rec.del;

      // The read address is a register chosen by the final VC alone
      xsch_ibuf_rd_s6[i].valid = grant.valid && !grant.pop_only;
      xsch_ibuf_rd_s6[i].vc    = grant.vc;
      xsch_ibuf_rd_s6[i].addr  = rec.addr;
    end
    for (int j = 0; j < NUM_PORTS; j++) begin
      pay_final_d[j]        = pay_first_q[j];
      pay_final_d[j].killed = pay_first_q[j].killed || port_hit[j];
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (first_q[i].valid) begin
        final_hit_d[i]  = first_hit_q[i] & ~kill_vc[i];
        final_word_d[i] = first_word_q[i] & ~kill_vc[i];
      end else begin
        final_hit_d[i]  = acc2[i] & ~cut2_vc[i];
        final_word_d[i] = acc2[i] & ~cut2_vc[i] & last2_vc[i];
      end
    end
  end

  // ==========================================================================
  // Stage 7: commit
  // ==========================================================================
  logic [NUM_PORTS-1:0] live;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      live[i] = final_q[i].grant.valid && !final_q[i].grant.killed &&
                !(tmo_xsch_abort[i].valid && tmo_xsch_abort[i].vc == final_q[i].grant.vc) &&
                (final_q[i].grant.outs & port_hit) == '0;

      xsch_ibuf_commit_s7[i].valid = live[i] && final_q[i].grant.last;
      xsch_ibuf_commit_s7[i].vc    = final_q[i].grant.vc;

      done_d[i].valid = live[i] && final_q[i].grant.last && final_q[i].tail;
      done_d[i].vc    = final_q[i].grant.vc;
    end
  end

  // Residue and packet state per input VC
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        logic here;
        here           = live[i] && final_q[i].grant.vc == VC_W'(v);
        served_d[i][v] = served_q[i][v];
        open_d[i][v]   = open_q[i][v];
        if (here) begin
          served_d[i][v] = final_q[i].grant.last ? '0 : served_q[i][v] | final_q[i].grant.outs;
          if (final_q[i].grant.last && final_q[i].tail) begin
            open_d[i][v] = 1'b0;
          end else if (final_q[i].head) begin
            open_d[i][v] = 1'b1;
          end
        end else if (!conn[i][v].valid) begin
          served_d[i][v] = '0;
          open_d[i][v]   = 1'b0;
        end
      end
    end
  end

  // Output slots, credits and owed words. At most one live grant holds each
  // output, so its fields are gathered as one-hot ORs over the inputs.
  typedef struct packed {
    logic [PORT_W-1:0] in_port;
    logic [VC_W-1:0]   in_vc;
    logic [VC_W-1:0]   out_vc;
    logic              head;
    logic              tail;
    logic              tail_past0;
    logic              del;
    logic              chg;
    logic              sec;
  } slot_fields_t;

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      logic         [NUM_PORTS-1:0] sel;
      slot_fields_t                 fields [NUM_PORTS];
      slot_fields_t                 taken;
      out_grant_t                   word_grant;

      for (int i = 0; i < NUM_PORTS; i++) begin
        sel[i]                   = live[i] && final_q[i].grant.outs[j];
        fields[i].in_port        = PORT_W'(i);
        fields[i].in_vc          = final_q[i].grant.vc;
        fields[i].out_vc         = final_q[i].out_vc[j];
        fields[i].head           = final_q[i].head;
        fields[i].tail           = final_q[i].tail;
        fields[i].tail_past0     = final_q[i].tail_past0;
        fields[i].del            = final_q[i].del[j];
        fields[i].chg            = final_q[i].chg[j];
        fields[i].sec            = final_q[i].sec[j];
      end
      for (int b = 0; b < $bits(slot_fields_t); b++) begin
        logic [NUM_PORTS-1:0] column;
        for (int i = 0; i < NUM_PORTS; i++) column[i] = fields[i][b];
        taken[b] = (sel & column) != '0;
      end

      word_grant            = '0;
      word_grant.valid      = sel != '0;
      word_grant.kind       = sel != '0 ? SLOT_WORD : SLOT_IDLE;
      word_grant.in_port    = taken.in_port;
      word_grant.in_vc      = taken.in_vc;
      word_grant.out_vc     = taken.out_vc;
      word_grant.head       = taken.head;
      word_grant.tail       = taken.tail;
      word_grant.tail_past0 = taken.tail_past0;
      word_grant.del        = taken.del;
      charge_valid[j]       = taken.chg;
      charge_vc[j]          = taken.out_vc;
      second_valid[j]       = taken.sec;
      second_vc[j]          = taken.out_vc;
      release_d[j].valid    = taken.tail;
      release_d[j].out_vc   = taken.out_vc;

      paid_valid[j] = pay_final_q[j].valid && !pay_final_q[j].killed && !port_hit[j];
      if (paid_valid[j]) begin
        grant_d[j]        = '0;
        grant_d[j].valid  = 1'b1;
        grant_d[j].kind   = pay_final_q[j].second ? SLOT_SECOND : SLOT_EEP;
        grant_d[j].out_vc = pay_final_q[j].out_vc;
      end else begin
        grant_d[j] = word_grant;
      end
    end
  end

  // ==========================================================================
  // Ends of uses and timer run conditions
  // ==========================================================================
  // The use of an output VC by its owner ends with the owner's tail, a close
  // of the owner's word, an abort of the owner's packet (a flush aborts each
  // VC of its port in turn) and the port going down. The owed second word
  // ends when it is paid, closed or lost with the port.
  logic [NUM_VCS-1:0] sink_run_d[NUM_PORTS];

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int w = 0; w < NUM_VCS; w++) begin
        logic tail_end;
        logic paid_end;
        logic owner_close;
        logic second_close;
        tail_end           = release_d[j].valid && release_d[j].out_vc == VC_W'(w);
        paid_end           = (paid_valid[j] && pay_final_q[j].second) &&
                             pay_final_q[j].out_vc == VC_W'(w);
        owner_close        = sink_close[j][w] && !tmo_xsch_close[j].second;
        second_close       = sink_close[j][w] && tmo_xsch_close[j].second;
        owner_end_d[j][w]  = !port_up[j] || tail_end || owner_close || abort_end[j][w];
        second_end_d[j][w] = !port_up[j] || paid_end || second_close;
      end
    end
  end

  // The owner's part of the run formed in the cycle of an end was read from
  // the state before it, so it is dropped, and the output VC's next owner is
  // timed from the start. A credit arriving now can send the word in the
  // match after next, ahead of the close that this run would bring, so the
  // run stops here and no EEP is owed behind a word that has already gone.
  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int w = 0; w < NUM_VCS; w++) begin
        logic [NUM_PORTS-1:0] column;
        for (int i = 0; i < NUM_PORTS; i++) column[i] = starved[i][j][w];
        sink_run_d[j][w] = (sink_second_d[j][w] || (column != '0 && !owner_end_d[j][w])) &&
                           port_up[j] && !codec_xsch_credit[j][w] &&
                           !txp_xsch_credit_return[j][w];
      end
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_hit_prev_q <= '0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        owner_end_q[i]  <= '0;
        second_end_q[i] <= '0;
        for (int v = 0; v < NUM_VCS; v++) begin
          served_q[i][v] <= '0;
          rec_q[i][v]    <= '0;
        end
        open_q[i]               <= '0;
        kill_prev_q[i]          <= '0;
        vc_prio_q[i]            <= '0;
        out_prio_q[i]           <= '0;
        first_q[i]              <= '0;
        final_q[i]              <= '0;
        first_hit_q[i]          <= '0;
        first_word_q[i]         <= '0;
        final_hit_q[i]          <= '0;
        final_word_q[i]         <= '0;
        pay_first_q[i]          <= '0;
        pay_final_q[i]          <= '0;
        xsch_xbar_grant_s7[i]   <= '0;
        xsch_conn_release_s7[i] <= '0;
        xsch_conn_done_s7[i]    <= '0;
        xsch_conn_eep_full[i]   <= '0;
        xsch_tmo_src_run[i]     <= '0;
        xsch_tmo_sink_run[i]    <= '0;
        xsch_tmo_sink_second[i] <= '0;
      end
    end else begin
      served_q    <= served_d;
      open_q      <= open_d;
      kill_prev_q <= kill_vc;
      port_hit_prev_q <= port_hit;
      vc_prio_q   <= vc_prio_d;
      out_prio_q  <= out_prio_d;
      rec_q       <= rec_d;
      first_q     <= first_d;
      final_q     <= final_d;
      first_hit_q  <= first_hit_d;
      first_word_q <= first_word_d;
      final_hit_q  <= final_hit_d;
      final_word_q <= final_word_d;
      pay_first_q <= pay_first_d;
      pay_final_q <= pay_final_d;
      owner_end_q  <= owner_end_d;
      second_end_q <= second_end_d;
      for (int i = 0; i < NUM_PORTS; i++) begin
        xsch_xbar_grant_s7[i]   <= grant_d[i];
        xsch_conn_release_s7[i] <= release_d[i];
        xsch_conn_done_s7[i]    <= done_d[i];
        xsch_conn_eep_full[i]   <= eep_full[i];
        xsch_tmo_src_run[i]     <= src_run[i];
        xsch_tmo_sink_run[i]    <= sink_run_d[i];
        xsch_tmo_sink_second[i] <= sink_second_d[i];
      end
    end
  end

  // The done of the last commit, by VC, while conn takes the next connection
  logic [NUM_VCS-1:0] done_vc_q[NUM_PORTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_PORTS; i++) done_vc_q[i] <= '0;
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        done_vc_q[i] <= '0;
        done_vc_q[i][done_d[i].vc] <= done_d[i].valid;
      end
    end
  end

  assign done_vc = done_vc_q;

  // The allocator voids the same closes of owners' words
  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) xsch_conn_ovc_end[j] = owner_end_q[j];
  end

endmodule
