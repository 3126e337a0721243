// ============================================================================
// grm_xsch.sv : pipelined two-iteration crossbar matcher
// ============================================================================

module grm_xsch
  import grm_pkg::*;
  import grm_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input conn_t         [NUM_PORTS-1:0][  NUM_VCS-1:0] conn_xsch_conn,
    input conn_t         [NUM_PORTS-1:0][  NUM_VCS-1:0] conn_xsch_next,
    input win_entry_t    [NUM_PORTS-1:0][  NUM_VCS-1:0] ibuf_xsch_win0,
    input win_entry_t    [NUM_PORTS-1:0][  NUM_VCS-1:0] ibuf_xsch_win1,
    input logic          [NUM_PORTS-1:0][NUM_BANKS-1:0] ibuf_xsch_bank_veto,
    input logic          [NUM_PORTS-1:0][  NUM_VCS-1:0] codec_xsch_credit,
    input logic          [NUM_PORTS-1:0][  NUM_VCS-1:0] txp_xsch_credit_return,
    input logic          [NUM_PORTS-1:0]                port_up,
    input close_branch_t [NUM_PORTS-1:0]                tmo_xsch_close,
    input src_abort_t    [NUM_PORTS-1:0]                tmo_xsch_abort,

    output rd_grant_t  [NUM_PORTS-1:0]              xsch_ibuf_rd_s5,
    output release_t   [NUM_PORTS-1:0]              xsch_conn_release_s5,
    output conn_done_t [NUM_PORTS-1:0]              xsch_conn_done_s5,
    output out_grant_t [NUM_PORTS-1:0]              xsch_xbar_grant_s5,
    output logic       [NUM_PORTS-1:0][NUM_VCS-1:0] xsch_tmo_src_run,
    output logic       [NUM_PORTS-1:0][NUM_VCS-1:0] xsch_tmo_sink_run
);

  // ==========================================================================
  // State
  // ==========================================================================
  // served: branches that already have the current word of the input VC
  // dropped: branches whose port went down during the current packet
  // open: the current packet's head has been granted
  logic        [NUM_PORTS-1:0] served_q   [NUM_PORTS] [NUM_VCS];
  logic        [NUM_PORTS-1:0] served_d   [NUM_PORTS] [NUM_VCS];
  logic        [NUM_PORTS-1:0] dropped_q  [NUM_PORTS] [NUM_VCS];
  logic        [NUM_PORTS-1:0] dropped_d  [NUM_PORTS] [NUM_VCS];
  logic        [  NUM_VCS-1:0] open_q     [NUM_PORTS];
  logic        [  NUM_VCS-1:0] open_d     [NUM_PORTS];
  in_match_t                   iter1_q    [NUM_PORTS];
  out_charge_t                 iter1_out_q[NUM_PORTS];
  out_charge_t                 iter1_out_d[NUM_PORTS];
  logic        [  NUM_VCS-1:0] vc_prio_q  [NUM_PORTS];
  logic        [  NUM_VCS-1:0] vc_prio_d  [NUM_PORTS];
  logic        [NUM_PORTS-1:0] out_prio_q [NUM_PORTS];
  logic        [NUM_PORTS-1:0] out_prio_d [NUM_PORTS];
  out_grant_t                  grant_q    [NUM_PORTS];
  out_grant_t                  grant_d    [NUM_PORTS];
  logic        [  NUM_VCS-1:0] src_run_d  [NUM_PORTS];
  logic        [  NUM_VCS-1:0] sink_run_d [NUM_PORTS];

  // Unpacked copies of the inputs, indexed by VC in the logic below
  conn_t                       conn       [NUM_PORTS] [NUM_VCS];
  conn_t                       next       [NUM_PORTS] [NUM_VCS];
  win_entry_t                  win0       [NUM_PORTS] [NUM_VCS];
  win_entry_t                  win1       [NUM_PORTS] [NUM_VCS];

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        conn[i][v] = conn_xsch_conn[i][v];
        next[i][v] = conn_xsch_next[i][v];
        win0[i][v] = ibuf_xsch_win0[i][v];
        win1[i][v] = ibuf_xsch_win1[i][v];
      end
    end
  end

  // ==========================================================================
  // Closes and aborts
  // ==========================================================================
  // A closed branch owes an EEP on its output VC. An aborted input VC closes
  // every branch still open, and none of its words is read in that cycle
  // because the rest of the packet is spilled.
  logic  [  NUM_VCS-1:0] aborting   [NUM_PORTS];
  logic  [  NUM_VCS-1:0] close_vc   [NUM_PORTS];
  logic  [  NUM_VCS-1:0] sink_close [NUM_PORTS];
  logic  [  NUM_VCS-1:0] named      [NUM_PORTS];
  conn_t                 conn_now   [NUM_PORTS][NUM_VCS];

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      aborting[i] = '0;
      if (tmo_xsch_abort[i].valid) begin
        aborting[i][tmo_xsch_abort[i].vc] = 1'b1;
      end
      for (int v = 0; v < NUM_VCS; v++) begin
        conn_now[i][v]       = conn[i][v];
        conn_now[i][v].valid = conn[i][v].valid && !aborting[i][v];
      end
    end

    for (int j = 0; j < NUM_PORTS; j++) begin
      sink_close[j] = '0;
      if (tmo_xsch_close[j].valid) begin
        sink_close[j][tmo_xsch_close[j].out_vc] = 1'b1;
      end
      close_vc[j] = sink_close[j];
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      logic [NUM_PORTS-1:0]           closing;
      logic [NUM_PORTS-1:0][VC_W-1:0] closing_vc;
      closing    = conn[i][tmo_xsch_abort[i].vc].branches & port_up &
                   ~dropped_q[i][tmo_xsch_abort[i].vc];
      closing_vc = conn[i][tmo_xsch_abort[i].vc].out_vc;
      if (tmo_xsch_abort[i].valid && conn[i][tmo_xsch_abort[i].vc].valid) begin
        for (int j = 0; j < NUM_PORTS; j++) begin
          if (closing[j]) begin
            close_vc[j][closing_vc[j]] = 1'b1;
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
  // Credits
  // ==========================================================================
  logic       [NUM_PORTS-1:0] charge_valid;
  logic       [     VC_W-1:0] charge_vc    [NUM_PORTS];
  logic       [NUM_PORTS-1:0] charge_second;
  logic       [  NUM_VCS-1:0] ovc_open     [NUM_PORTS];
  logic       [  NUM_VCS-1:0] ovc_now      [NUM_PORTS];
  logic       [  NUM_VCS-1:0] credit_ge1   [NUM_PORTS];
  logic       [  NUM_VCS-1:0] ahead_ge1    [NUM_PORTS];
  logic       [  NUM_VCS-1:0] second_owed  [NUM_PORTS];
  logic       [NUM_PORTS-1:0] extra_valid;
  slot_kind_e                 extra_kind   [NUM_PORTS];
  logic       [     VC_W-1:0] extra_vc     [NUM_PORTS];

  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_credit
    grm_xsch_credit u_credit (
        .clk          (clk),
        .rst_n        (rst_n),
        .port_up      (port_up[j]),
        .codec_credit (codec_xsch_credit[j]),
        .credit_return(txp_xsch_credit_return[j]),
        .charge_valid (charge_valid[j]),
        .charge_vc    (charge_vc[j]),
        .charge_second(charge_second[j]),
        .ahead_valid  (iter1_out_q[j].valid && iter1_out_q[j].charge != '0),
        .ahead_vc     (iter1_out_q[j].out_vc),
        .close_vc     (close_vc[j]),
        .sink_close_vc(sink_close[j]),
        .owner_named  (named[j]),
        .ovc_open     (ovc_open[j]),
        .credit_ge1   (credit_ge1[j]),
        .ahead_ge1    (ahead_ge1[j]),
        .second_owed  (second_owed[j]),
        .extra_valid  (extra_valid[j]),
        .extra_kind   (extra_kind[j]),
        .extra_vc     (extra_vc[j])
    );
  end

  // ==========================================================================
  // Output slots taken before matching
  // ==========================================================================
  // An owed EEP or second word ready to go takes its port's slot
  logic [NUM_PORTS-1:0] block_now;
  logic [NUM_PORTS-1:0] block_ahead;

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      ovc_now[j]     = ovc_open[j] & ~close_vc[j];
      block_now[j]   = extra_valid[j];
      block_ahead[j] = iter1_out_q[j].valid && iter1_out_q[j].second;
    end
  end

  // ==========================================================================
  // Requests on the current state
  // ==========================================================================
  logic [NUM_PORTS-1:0] owed_now[NUM_PORTS][NUM_VCS];
  logic [NUM_PORTS-1:0] req_now [NUM_PORTS][NUM_VCS];
  logic [  NUM_VCS-1:0] starved [NUM_PORTS][NUM_PORTS];

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        owed_now[i][v] = '0;
        if (conn_now[i][v].valid && win0[i][v].valid) begin
          owed_now[i][v] = conn_now[i][v].branches & ~served_q[i][v];
        end
      end
    end
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_req_now
    grm_xsch_req u_req (
        .conn      (conn_now[i]),
        .word      (win0[i]),
        .served    (served_q[i]),
        .dropped   (dropped_q[i]),
        .open      (open_q[i]),
        .port_up   (port_up),
        .ovc_open  (ovc_now),
        .credit_ge1(credit_ge1),
        .bank_veto (ibuf_xsch_bank_veto[i]),
        .out_block (block_now),
        .req       (req_now[i]),
        .starved   (starved[i])
    );
  end

  // ==========================================================================
  // Requests of the next match
  // ==========================================================================
  // The next match starts before this one ends, so it assumes that this
  // match's first-iteration grants stand. A VC whose word goes to its last
  // branch moves on to the following word, and at a tail to the next
  // connection. The final stage corrects whatever turns out otherwise.
  conn_t                      ahead_conn   [NUM_PORTS][NUM_VCS];
  win_entry_t                 ahead_word   [NUM_PORTS][NUM_VCS];
  logic       [NUM_PORTS-1:0] ahead_served [NUM_PORTS][NUM_VCS];
  logic       [NUM_PORTS-1:0] ahead_dropped[NUM_PORTS][NUM_VCS];
  logic       [  NUM_VCS-1:0] ahead_open   [NUM_PORTS];
  logic       [NUM_PORTS-1:0] req_ahead    [NUM_PORTS][NUM_VCS];
  // verilator lint_off UNUSEDSIGNAL
  logic       [  NUM_VCS-1:0] ahead_starved[NUM_PORTS][NUM_PORTS];
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        logic took;
        logic word_done;
        took      = iter1_q[i].valid && iter1_q[i].vc == VC_W'(v);
        word_done = took && (owed_now[i][v] & ~iter1_q[i].outs) == '0;

        ahead_conn[i][v]    = conn[i][v];
        ahead_word[i][v]    = win0[i][v];
        ahead_served[i][v]  = served_q[i][v];
        ahead_dropped[i][v] = dropped_q[i][v];
        ahead_open[i][v]    = open_q[i][v] || took;
        if (word_done) begin
          ahead_word[i][v]   = win1[i][v];
          ahead_served[i][v] = '0;
          if (win0[i][v].desc.tail) begin
            ahead_conn[i][v]    = next[i][v];
            ahead_dropped[i][v] = '0;
            ahead_open[i][v]    = 1'b0;
          end
        end else if (took) begin
          ahead_served[i][v] = served_q[i][v] | iter1_q[i].outs;
        end
      end
    end
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_req_ahead
    grm_xsch_req u_req (
        .conn      (ahead_conn[i]),
        .word      (ahead_word[i]),
        .served    (ahead_served[i]),
        .dropped   (ahead_dropped[i]),
        .open      (ahead_open[i]),
        .port_up   (port_up),
        .ovc_open  (ovc_open),
        .credit_ge1(ahead_ge1),
        .bank_veto (ibuf_xsch_bank_veto[i]),
        .out_block (block_ahead),
        .req       (req_ahead[i]),
        .starved   (ahead_starved[i])
    );
  end

  // ==========================================================================
  // Iteration 1 of the next match
  // ==========================================================================
  in_match_t match1[NUM_PORTS];

  grm_xsch_iter u_iter1 (
      .req     (req_ahead),
      .vc_prio (vc_prio_q),
      .out_prio(out_prio_q),
      .in_match(match1)
  );

  // Pointers move on first-iteration accepts only
  logic [NUM_PORTS-1:0]           cand_head;
  logic [NUM_PORTS-1:0]           cand_tail;
  logic [NUM_PORTS-1:0]           cand_past0;
  logic [NUM_PORTS-1:0]           cand_del   [NUM_PORTS];
  logic [NUM_PORTS-1:0][VC_W-1:0] cand_out_vc[NUM_PORTS];

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      cand_head[i]   = ahead_word[i][match1[i].vc].desc.head;
      cand_tail[i]   = ahead_word[i][match1[i].vc].desc.tail;
      cand_past0[i]  = ahead_word[i][match1[i].vc].desc.tail_past0;
      cand_del[i]    = ahead_conn[i][match1[i].vc].del_mask;
      cand_out_vc[i] = ahead_conn[i][match1[i].vc].out_vc;

      vc_prio_d[i]   = vc_prio_q[i];
      if (match1[i].valid) begin
        vc_prio_d[i] = vc_prio_after(NUM_VCS'(1) << match1[i].vc);
      end
    end

    for (int j = 0; j < NUM_PORTS; j++) begin
      logic [NUM_PORTS-1:0] winner;
      out_prio_d[j]  = out_prio_q[j];
      iter1_out_d[j] = '0;
      winner         = '0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (match1[i].outs[j]) begin
          winner[i] = 1'b1;
          iter1_out_d[j].valid = 1'b1;
          iter1_out_d[j].out_vc = cand_out_vc[i][j];
          iter1_out_d[j].charge =
              word_charge(cand_head[i], cand_tail[i], cand_past0[i], cand_del[i][j]);
          iter1_out_d[j].second =
              word_second(cand_head[i], cand_tail[i], cand_past0[i], cand_del[i][j]);
        end
      end
      if (winner != '0) begin
        out_prio_d[j] = port_prio_after(winner);
      end
    end
  end

  // ==========================================================================
  // Iteration 2 of this match
  // ==========================================================================
  // First-iteration grants are rebased on the current word, residue,
  // connection and credits. Inputs and outputs they leave unmatched take
  // part in iteration 2, and a matched input may add branches of its word.
  logic      [NUM_PORTS-1:0] usable   [NUM_PORTS];
  logic      [NUM_PORTS-1:0] in_taken;
  logic      [NUM_PORTS-1:0] out_taken;
  logic      [NUM_PORTS-1:0] req2     [NUM_PORTS] [NUM_VCS];
  in_match_t                 match2   [NUM_PORTS];

  always_comb begin
    out_taken = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      usable[i]   = iter1_q[i].valid ? iter1_q[i].outs & req_now[i][iter1_q[i].vc] : '0;
      in_taken[i] = usable[i] != '0;
      out_taken   = out_taken | usable[i];
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        req2[i][v] = req_now[i][v] & ~out_taken;
        if (in_taken[i] && iter1_q[i].vc != VC_W'(v)) begin
          req2[i][v] = '0;
        end
      end
    end
  end

  grm_xsch_iter u_iter2 (
      .req     (req2),
      .vc_prio (vc_prio_q),
      .out_prio(out_prio_q),
      .in_match(match2)
  );

  // ==========================================================================
  // Final stage
  // ==========================================================================
  logic       [     VC_W-1:0] final_vc   [NUM_PORTS];
  logic       [NUM_PORTS-1:0] final_outs [NUM_PORTS];
  logic       [NUM_PORTS-1:0] final_dead [NUM_PORTS];
  logic       [NUM_PORTS-1:0] final_last;
  conn_t                      final_conn [NUM_PORTS];
  win_entry_t                 final_word [NUM_PORTS];
  logic       [  NUM_VCS-1:0] closed_word[NUM_PORTS];
  logic       [  NUM_VCS-1:0] closed_pick[NUM_PORTS];

  // A word whose last owed branches were closed has reached every branch
  // left. It is freed at once by a read without an output, ahead of any
  // grant of its input, so that a spill of the rest of the packet that the
  // close may start never meets it.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        closed_word[i][v] = conn_now[i][v].valid && win0[i][v].valid && served_q[i][v] != '0 &&
                            owed_now[i][v] == '0 &&
                            !ibuf_xsch_bank_veto[i][win0[i][v].desc.addr[0]];
      end
      closed_pick[i] = closed_word[i] & (~closed_word[i] + NUM_VCS'(1));
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      logic [NUM_PORTS-1:0] owed;
      logic                 freeing;
      logic [     VC_W-1:0] rd_vc;
      logic                 rd_last;
      logic                 done;

      final_vc[i]   = in_taken[i] ? iter1_q[i].vc : match2[i].vc;
      final_conn[i] = conn_now[i][final_vc[i]];
      final_word[i] = win0[i][final_vc[i]];
      owed          = owed_now[i][final_vc[i]];
      freeing       = closed_word[i] != '0;
      final_outs[i] = freeing ? '0 : usable[i] | match2[i].outs;
      final_dead[i] = final_outs[i] & (dropped_q[i][final_vc[i]] | ~port_up);
      final_last[i] = final_outs[i] != '0 && (owed & ~final_outs[i]) == '0;

      rd_vc   = final_vc[i];
      for (int v = 0; v < NUM_VCS; v++) begin
        if (freeing && closed_pick[i][v]) begin
          rd_vc = VC_W'(v);
        end
      end
      rd_last = final_last[i] || freeing;
      done    = rd_last && win0[i][rd_vc].desc.tail;

      xsch_ibuf_rd_s5[i].valid   = final_outs[i] != '0 || freeing;
      xsch_ibuf_rd_s5[i].vc      = rd_vc;
      xsch_ibuf_rd_s5[i].addr    = win0[i][rd_vc].desc.addr;
      xsch_ibuf_rd_s5[i].last    = rd_last;

      xsch_conn_done_s5[i].valid = done;
      xsch_conn_done_s5[i].vc    = rd_vc;

      // Residue, cut branches and packet state per input VC
      for (int v = 0; v < NUM_VCS; v++) begin
        logic this_vc;
        logic granted;
        this_vc = rd_vc == VC_W'(v);
        granted = final_vc[i] == VC_W'(v) && final_outs[i] != '0;

        served_d[i][v] = served_q[i][v];
        if (granted) begin
          served_d[i][v] = final_last[i] ? '0 : served_q[i][v] | final_outs[i];
        end else if ((freeing && this_vc) || !conn_now[i][v].valid) begin
          served_d[i][v] = '0;
        end

        dropped_d[i][v] = dropped_q[i][v] | (conn[i][v].branches & ~port_up);
        open_d[i][v]    = open_q[i][v] || (granted && final_word[i].desc.head);
        if (!conn_now[i][v].valid || conn_now[i][v].branches == '0 || (this_vc && done)) begin
          dropped_d[i][v] = '0;
          open_d[i][v]    = 1'b0;
        end

        // A grant restarts the source timer, and so does a word that no
        // branch has, at the window head or behind it
        src_run_d[i][v] = open_q[i][v] && conn_now[i][v].valid && !granted &&
                          !(win0[i][v].valid && served_q[i][v] == '0) && !win1[i][v].valid;
      end
    end
  end

  // ==========================================================================
  // Output slots
  // ==========================================================================
  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      out_grant_t           word_grant;
      logic       [VC_W-1:0] release_vc;
      logic                  releasing;
      word_grant       = '0;
      word_grant.kind  = SLOT_IDLE;
      releasing        = 1'b0;
      release_vc       = '0;
      charge_valid[j]  = 1'b0;
      charge_vc[j]     = '0;
      charge_second[j] = 1'b0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (final_outs[i][j]) begin
          releasing  = final_word[i].desc.tail;
          release_vc = final_conn[i].out_vc[j];
        end
        if (final_outs[i][j] && !final_dead[i][j]) begin
          word_grant.valid      = 1'b1;
          word_grant.kind       = SLOT_WORD;
          word_grant.in_port    = PORT_W'(i);
          word_grant.in_vc      = final_vc[i];
          word_grant.out_vc     = final_conn[i].out_vc[j];
          word_grant.head       = final_word[i].desc.head;
          word_grant.tail       = final_word[i].desc.tail;
          word_grant.tail_past0 = final_word[i].desc.tail_past0;
          word_grant.del        = final_conn[i].del_mask[j];
          charge_vc[j]          = final_conn[i].out_vc[j];
          charge_valid[j]       = word_charge(
            final_word[i].desc.head,
            final_word[i].desc.tail,
            final_word[i].desc.tail_past0,
            final_conn[i].del_mask[j]
          ) != '0;
          charge_second[j] = word_second(
            final_word[i].desc.head,
            final_word[i].desc.tail,
            final_word[i].desc.tail_past0,
            final_conn[i].del_mask[j]
          );
        end
      end

      xsch_conn_release_s5[j].valid  = releasing;
      xsch_conn_release_s5[j].out_vc = release_vc;

      if (extra_valid[j]) begin
        grant_d[j]        = '0;
        grant_d[j].valid  = 1'b1;
        grant_d[j].kind   = extra_kind[j];
        grant_d[j].out_vc = extra_vc[j];
      end else begin
        grant_d[j] = word_grant;
      end
    end
  end

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      xsch_xbar_grant_s5[j] = grant_q[j];
    end
  end

  // ==========================================================================
  // Timer run conditions
  // ==========================================================================
  // The owner of an output VC is the one input VC whose connection names it,
  // so the starved requests of all input VCs are merged per output VC
  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      sink_run_d[j] = second_owed[j] & ~credit_ge1[j];
      for (int i = 0; i < NUM_PORTS; i++) begin
        sink_run_d[j] = sink_run_d[j] | starved[i][j];
      end
      if (grant_d[j].valid) begin
        sink_run_d[j][grant_d[j].out_vc] = 1'b0;
      end
      // A credit arriving now can send the tail in the next cycle, ahead of
      // the close that this run would bring two cycles later. The run stops
      // here, so that no EEP is owed behind a packet that has ended.
      sink_run_d[j] = sink_run_d[j] & ~codec_xsch_credit[j] & ~txp_xsch_credit_return[j];
      if (!port_up[j]) begin
        sink_run_d[j] = '0;
      end
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          served_q[i][v]  <= '0;
          dropped_q[i][v] <= '0;
        end
        open_q[i]              <= '0;
        iter1_q[i]             <= '0;
        iter1_out_q[i]         <= '0;
        vc_prio_q[i]           <= '0;
        out_prio_q[i]          <= '0;
        grant_q[i]             <= '0;
        xsch_tmo_src_run[i]    <= '0;
        xsch_tmo_sink_run[i]   <= '0;
      end
    end else begin
      served_q    <= served_d;
      dropped_q   <= dropped_d;
      open_q      <= open_d;
      iter1_q     <= match1;
      iter1_out_q <= iter1_out_d;
      vc_prio_q   <= vc_prio_d;
      out_prio_q  <= out_prio_d;
      grant_q     <= grant_d;
      for (int i = 0; i < NUM_PORTS; i++) begin
        xsch_tmo_src_run[i]  <= src_run_d[i];
        xsch_tmo_sink_run[i] <= sink_run_d[i];
      end
    end
  end

endmodule
