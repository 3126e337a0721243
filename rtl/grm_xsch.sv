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
    input close_branch_t [NUM_PORTS-1:0]                               tmo_xsch_close,
    input src_abort_t    [NUM_PORTS-1:0]                               tmo_xsch_abort,

    output rd_launch_t [NUM_PORTS-1:0]              xsch_ibuf_rd_s6,
    output rd_commit_t [NUM_PORTS-1:0]              xsch_ibuf_commit_s7,
    output release_t   [NUM_PORTS-1:0]              xsch_conn_release_s7,
    output conn_done_t [NUM_PORTS-1:0]              xsch_conn_done_s7,
    output logic       [NUM_PORTS-1:0][NUM_VCS-1:0] xsch_conn_eep_full,
    output out_grant_t [NUM_PORTS-1:0]              xsch_xbar_grant_s7,
    output logic       [NUM_PORTS-1:0][NUM_VCS-1:0] xsch_tmo_src_run,
    output logic       [NUM_PORTS-1:0][NUM_VCS-1:0] xsch_tmo_sink_run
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
  in_grant_t                  first_q   [NUM_PORTS];
  in_grant_t                  first_d   [NUM_PORTS];
  fin_grant_t                 final_q   [NUM_PORTS];
  fin_grant_t                 final_d   [NUM_PORTS];
  pay_t                       pay_first_q[NUM_PORTS];
  pay_t                       pay_first_d[NUM_PORTS];
  pay_t                       pay_final_q[NUM_PORTS];
  pay_t                       pay_final_d[NUM_PORTS];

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
  logic       [  NUM_VCS-1:0] close_vc      [NUM_PORTS];
  logic       [  NUM_VCS-1:0] sink_close    [NUM_PORTS];
  logic       [  NUM_VCS-1:0] named         [NUM_PORTS];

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
        .close_vc      (close_vc[j]),
        .sink_close_vc (sink_close[j]),
        .owner_named   (named[j]),
        .first_pay     (pay_first_q[j]),
        .final_pay     (pay_final_q[j]),
        .ovc_ge1       (ovc_ge1[j]),
        .ovc_ge2       (ovc_ge2[j]),
        .ovc_ge3       (ovc_ge3[j]),
        .ovc_owed      (ovc_owed[j]),
        .second_starved(second_starved[j]),
        .eep_full      (eep_full[j]),
        .pay           (pay_new[j])
    );
  end

  // Closes owe EEPs: a sink close on its output VC, an abort on every branch
  // of the input VC's packet that is still up
  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      sink_close[j] = '0;
      if (tmo_xsch_close[j].valid) begin
        sink_close[j][tmo_xsch_close[j].out_vc] = 1'b1;
      end
      close_vc[j] = sink_close[j];
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      logic [NUM_PORTS-1:0]           abort_branches;
      logic [NUM_PORTS-1:0][VC_W-1:0] abort_out_vc;
      abort_branches = conn[i][tmo_xsch_abort[i].vc].valid ?
                       conn[i][tmo_xsch_abort[i].vc].branches : '0;
      abort_out_vc   = conn[i][tmo_xsch_abort[i].vc].out_vc;
      if (tmo_xsch_abort[i].valid) begin
        for (int j = 0; j < NUM_PORTS; j++) begin
          if (abort_branches[j] && port_up[j]) begin
            close_vc[j][abort_out_vc[j]] = 1'b1;
          end
        end
      end
    end
  end

  // Output VCs named by a current connection, which a sink close cuts
  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      named[j] = '0;
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int j = 0; j < NUM_PORTS; j++) begin
          if (conn[i][v].valid && conn[i][v].branches[j]) begin
            named[j][conn[i][v].out_vc[j]] = 1'b1;
          end
        end
      end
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
        .port_up    (port_up),
        .ovc_ge1    (ovc_ge1),
        .ovc_ge2    (ovc_ge2),
        .ovc_ge3    (ovc_ge3),
        .ovc_owed   (ovc_owed),
        .bank_veto  (ibuf_xsch_bank_veto[i]),
        .out_block  (pay_block),
        .rec        (rec_d[i]),
        .pop_valid  (pop_valid[i]),
        .pop_vc     (pop_vc[i]),
        .starved    (starved[i]),
        .src_run    (src_run[i])
    );
  end

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        req[i][v]  = rec_d[i][v].req;
        owed[i][v] = rec_d[i][v].owed;
      end
    end
  end

  in_match_t            match1   [NUM_PORTS];
  logic [  NUM_VCS-1:0] acc1     [NUM_PORTS];
  logic [NUM_PORTS-1:0] won1     [NUM_PORTS];
  logic [NUM_PORTS-1:0] last1;

  grm_xsch_iter u_iter1 (
      .req     (req),
      .vc_prio (vc_prio_q),
      .out_prio(out_prio_q),
      .owed    (owed),
      .in_match(match1),
      .vc_acc  (acc1),
      .out_won (won1),
      .last    (last1)
  );

  // Pointers move on first-iteration accepts only
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      vc_prio_d[i] = match1[i].valid ? vc_prio_after(acc1[i]) : vc_prio_q[i];
    end
    for (int j = 0; j < NUM_PORTS; j++) begin
      out_prio_d[j] = won1[j] != '0 ? port_prio_after(won1[j]) : out_prio_q[j];
    end
  end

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

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      first_d[i] = '0;
      if (pop_valid[i]) begin
        first_d[i].valid    = 1'b1;
        first_d[i].pop_only = 1'b1;
        first_d[i].vc       = pop_vc[i];
        first_d[i].last     = 1'b1;
        first_d[i].killed   = kill_vc[i][pop_vc[i]];
      end else if (match1[i].valid) begin
        first_d[i].valid  = 1'b1;
        first_d[i].vc     = match1[i].vc;
        first_d[i].outs   = match1[i].outs;
        first_d[i].last   = last1[i];
        first_d[i].killed = kill_vc[i][match1[i].vc] || (match1[i].outs & port_hit) != '0;
      end
    end
    for (int j = 0; j < NUM_PORTS; j++) begin
      pay_first_d[j]        = pay_new[j];
      pay_first_d[j].killed = port_hit[j];
    end
  end

  // ==========================================================================
  // Stage 6: iteration 2 and read launch
  // ==========================================================================
  // Inputs and outputs that iteration 1 left free match among the requests
  // left over, which were formed with the same view of the grants in flight
  logic [NUM_PORTS-1:0] out_taken;
  logic [NUM_PORTS-1:0] req2     [NUM_PORTS][NUM_VCS];
  logic [NUM_PORTS-1:0] owed2    [NUM_PORTS][NUM_VCS];

  always_comb begin
    out_taken = '0;
    for (int j = 0; j < NUM_PORTS; j++) begin
      out_taken[j] = pay_first_q[j].valid;
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      out_taken = out_taken | first_q[i].outs;
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        req2[i][v]  = first_q[i].valid ? '0 : rec_q[i][v].req & ~out_taken;
        owed2[i][v] = rec_q[i][v].owed;
      end
    end
  end

  in_match_t            match2[NUM_PORTS];
  // verilator lint_off UNUSEDSIGNAL
  logic [  NUM_VCS-1:0] acc2  [NUM_PORTS];
  logic [NUM_PORTS-1:0] won2  [NUM_PORTS];
  // verilator lint_on UNUSEDSIGNAL
  logic [NUM_PORTS-1:0] last2;

  grm_xsch_iter u_iter2 (
      .req     (req2),
      .vc_prio (vc_prio_q),
      .out_prio(out_prio_q),
      .owed    (owed2),
      .in_match(match2),
      .vc_acc  (acc2),
      .out_won (won2),
      .last    (last2)
  );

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
        grant.killed = first_q[i].killed || kill_vc[i][first_q[i].vc];
      end else begin
        grant          = '0;
        grant.valid    = match2[i].valid;
        grant.vc       = match2[i].vc;
        grant.outs     = match2[i].outs;
        grant.last     = last2[i];
        grant.killed   = kill_vc[i][match2[i].vc] || kill_prev_q[i][match2[i].vc] ||
                         (match2[i].outs & (port_hit | port_hit_prev_q)) != '0;
      end
      rec = rec_q[i][grant.vc];

      final_d[i].grant      = grant;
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
  end

  // ==========================================================================
  // Stage 7: commit
  // ==========================================================================
  logic [NUM_PORTS-1:0] live;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      live[i] = final_q[i].grant.valid && !final_q[i].grant.killed &&
                !kill_final[i][final_q[i].grant.vc];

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

  // Output slots, credits and owed words
  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      out_grant_t word_grant;
      word_grant      = '0;
      word_grant.kind = SLOT_IDLE;
      release_d[j]    = '0;
      charge_valid[j] = 1'b0;
      charge_vc[j]    = '0;
      second_valid[j] = 1'b0;
      second_vc[j]    = '0;

      for (int i = 0; i < NUM_PORTS; i++) begin
        if (live[i] && final_q[i].grant.outs[j]) begin
          word_grant.valid      = 1'b1;
          word_grant.kind       = SLOT_WORD;
          word_grant.in_port    = PORT_W'(i);
          word_grant.in_vc      = final_q[i].grant.vc;
          word_grant.out_vc     = final_q[i].out_vc[j];
          word_grant.head       = final_q[i].head;
          word_grant.tail       = final_q[i].tail;
          word_grant.tail_past0 = final_q[i].tail_past0;
          word_grant.del        = final_q[i].del[j];
          charge_valid[j]       = final_q[i].chg[j];
          charge_vc[j]          = final_q[i].out_vc[j];
          second_valid[j]       = final_q[i].sec[j];
          second_vc[j]          = final_q[i].out_vc[j];
          release_d[j].valid    = final_q[i].tail;
          release_d[j].out_vc   = final_q[i].out_vc[j];
        end
      end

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
  // Timer run conditions
  // ==========================================================================
  logic [NUM_VCS-1:0] sink_run_d[NUM_PORTS];
  logic [NUM_VCS-1:0] src_run_d [NUM_PORTS];

  // A credit arriving now can send the word in the match after next, ahead
  // of the close that this run would bring, so the run stops here and no EEP
  // is owed behind a word that has already gone
  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      sink_run_d[j] = second_starved[j];
      for (int i = 0; i < NUM_PORTS; i++) begin
        sink_run_d[j] = sink_run_d[j] | starved[i][j];
      end
      sink_run_d[j] = sink_run_d[j] & ~codec_xsch_credit[j] & ~txp_xsch_credit_return[j];
      if (!port_up[j]) begin
        sink_run_d[j] = '0;
      end
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      src_run_d[i] = src_run[i];
      if (first_d[i].valid) begin
        src_run_d[i][first_d[i].vc] = 1'b0;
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
        pay_first_q[i]          <= '0;
        pay_final_q[i]          <= '0;
        xsch_xbar_grant_s7[i]   <= '0;
        xsch_conn_release_s7[i] <= '0;
        xsch_conn_done_s7[i]    <= '0;
        xsch_conn_eep_full[i]   <= '0;
        xsch_tmo_src_run[i]     <= '0;
        xsch_tmo_sink_run[i]    <= '0;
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
      pay_first_q <= pay_first_d;
      pay_final_q <= pay_final_d;
      for (int i = 0; i < NUM_PORTS; i++) begin
        xsch_xbar_grant_s7[i]   <= grant_d[i];
        xsch_conn_release_s7[i] <= release_d[i];
        xsch_conn_done_s7[i]    <= done_d[i];
        xsch_conn_eep_full[i]   <= eep_full[i];
        xsch_tmo_src_run[i]     <= src_run_d[i];
        xsch_tmo_sink_run[i]    <= sink_run_d[i];
      end
    end
  end

  // The done of the last commit, by VC, while conn takes the next connection
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      done_vc[i] = '0;
      if (xsch_conn_done_s7[i].valid) begin
        done_vc[i][xsch_conn_done_s7[i].vc] = 1'b1;
      end
    end
  end

endmodule
