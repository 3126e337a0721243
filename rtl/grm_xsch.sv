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

    output rd_grant_t  [NUM_PORTS-1:0] xsch_ibuf_rd_s5,
    output release_t   [NUM_PORTS-1:0] xsch_conn_release_s5,
    output conn_done_t [NUM_PORTS-1:0] xsch_conn_done_s5,
    output out_grant_t [NUM_PORTS-1:0] xsch_xbar_grant_s5
);

  // ==========================================================================
  // State
  // ==========================================================================
  // served: branches that already have the current word of the input VC
  logic        [NUM_PORTS-1:0] served_q   [NUM_PORTS] [NUM_VCS];
  logic        [NUM_PORTS-1:0] served_d   [NUM_PORTS] [NUM_VCS];
  in_match_t                   iter1_q    [NUM_PORTS];
  out_charge_t                 iter1_out_q[NUM_PORTS];
  out_charge_t                 iter1_out_d[NUM_PORTS];
  logic        [  NUM_VCS-1:0] vc_prio_q  [NUM_PORTS];
  logic        [  NUM_VCS-1:0] vc_prio_d  [NUM_PORTS];
  logic        [NUM_PORTS-1:0] out_prio_q [NUM_PORTS];
  logic        [NUM_PORTS-1:0] out_prio_d [NUM_PORTS];
  out_grant_t                  grant_q    [NUM_PORTS];
  out_grant_t                  grant_d    [NUM_PORTS];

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
  // Credits
  // ==========================================================================
  logic    [NUM_PORTS-1:0] charge_valid;
  logic    [     VC_W-1:0] charge_vc    [NUM_PORTS];
  charge_t                 charge       [NUM_PORTS];
  logic    [NUM_PORTS-1:0] eep_grant;
  logic    [  NUM_VCS-1:0] ovc_open     [NUM_PORTS];
  logic    [  NUM_VCS-1:0] credit_ge1   [NUM_PORTS];
  logic    [  NUM_VCS-1:0] credit_ge2   [NUM_PORTS];
  logic    [  NUM_VCS-1:0] ahead_ge1    [NUM_PORTS];
  logic    [  NUM_VCS-1:0] ahead_ge2    [NUM_PORTS];
  logic    [NUM_PORTS-1:0] eep_ready;
  logic    [     VC_W-1:0] eep_vc       [NUM_PORTS];

  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_credit
    grm_xsch_credit u_credit (
        .clk          (clk),
        .rst_n        (rst_n),
        .port_up      (port_up[j]),
        .codec_credit (codec_xsch_credit[j]),
        .credit_return(txp_xsch_credit_return[j]),
        .charge_valid (charge_valid[j]),
        .charge_vc    (charge_vc[j]),
        .charge       (charge[j]),
        .ahead_valid  (iter1_out_q[j].valid),
        .ahead_vc     (iter1_out_q[j].out_vc),
        .ahead_charge (iter1_out_q[j].charge),
        .close        (tmo_xsch_close[j]),
        .eep_grant    (eep_grant[j]),
        .ovc_open     (ovc_open[j]),
        .credit_ge1   (credit_ge1[j]),
        .credit_ge2   (credit_ge2[j]),
        .ahead_ge1    (ahead_ge1[j]),
        .ahead_ge2    (ahead_ge2[j]),
        .eep_ready    (eep_ready[j]),
        .eep_vc       (eep_vc[j])
    );
  end

  // ==========================================================================
  // Output slots taken before matching
  // ==========================================================================
  // A deleted tail with its end marker past byte 0 owns the next slot of its
  // port, and a ready owed EEP takes the slot ahead of any word
  logic [NUM_PORTS-1:0] hold;
  logic [NUM_PORTS-1:0] block_now;
  logic [NUM_PORTS-1:0] block_ahead;

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      hold[j] = grant_q[j].valid && grant_q[j].kind == SLOT_WORD && grant_q[j].del &&
                !grant_q[j].head && grant_q[j].tail && grant_q[j].tail_past0;
      block_now[j] = hold[j] || eep_ready[j];
      block_ahead[j] = iter1_out_q[j].valid && iter1_out_q[j].second;
    end
  end

  // ==========================================================================
  // Requests on the current state
  // ==========================================================================
  logic [NUM_PORTS-1:0] owed_now[NUM_PORTS][NUM_VCS];
  logic [NUM_PORTS-1:0] req_now [NUM_PORTS][NUM_VCS];

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        owed_now[i][v] = '0;
        if (conn[i][v].valid && win0[i][v].valid) begin
          owed_now[i][v] = conn[i][v].branches & ~served_q[i][v];
        end
      end
    end
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_req_now
    grm_xsch_req u_req (
        .conn      (conn[i]),
        .word      (win0[i]),
        .served    (served_q[i]),
        .ovc_open  (ovc_open),
        .credit_ge1(credit_ge1),
        .credit_ge2(credit_ge2),
        .bank_veto (ibuf_xsch_bank_veto[i]),
        .out_block (block_now),
        .req       (req_now[i])
    );
  end

  // ==========================================================================
  // Requests of the next match
  // ==========================================================================
  // The next match starts before this one ends, so it assumes that this
  // match's first-iteration grants will stand. A VC whose word goes to its
  // last branch moves on to the following word, and at a tail to the next
  // connection. The final stage corrects whatever turns out otherwise.
  conn_t                      ahead_conn  [NUM_PORTS][NUM_VCS];
  win_entry_t                 ahead_word  [NUM_PORTS][NUM_VCS];
  logic       [NUM_PORTS-1:0] ahead_served[NUM_PORTS][NUM_VCS];
  logic       [NUM_PORTS-1:0] req_ahead   [NUM_PORTS][NUM_VCS];

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        logic took;
        logic word_done;
        took               = iter1_q[i].valid && iter1_q[i].vc == VC_W'(v);
        word_done          = took && (owed_now[i][v] & ~iter1_q[i].outs) == '0;

        ahead_conn[i][v]   = conn[i][v];
        ahead_word[i][v]   = win0[i][v];
        ahead_served[i][v] = served_q[i][v];
        if (word_done) begin
          ahead_word[i][v]   = win1[i][v];
          ahead_served[i][v] = '0;
          if (win0[i][v].desc.tail) begin
            ahead_conn[i][v] = next[i][v];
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
        .ovc_open  (ovc_open),
        .credit_ge1(ahead_ge1),
        .credit_ge2(ahead_ge2),
        .bank_veto (ibuf_xsch_bank_veto[i]),
        .out_block (block_ahead),
        .req       (req_ahead[i])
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

      vc_prio_d[i] = vc_prio_q[i];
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
  // Ports matched in iteration 1 stay out, except that a multicast input may
  // add branches of the same word
  logic      [NUM_PORTS-1:0] iter1_taken;
  logic      [NUM_PORTS-1:0] req2        [NUM_PORTS] [NUM_VCS];
  in_match_t                 match2      [NUM_PORTS];

  always_comb begin
    iter1_taken = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      iter1_taken = iter1_taken | iter1_q[i].outs;
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        req2[i][v] = req_now[i][v] & ~iter1_taken;
        if (iter1_q[i].valid && iter1_q[i].vc != VC_W'(v)) begin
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
  // Iteration-1 grants are rebased on the current word, residue, connection
  // and credits. A grant that no longer holds is dropped here and nowhere
  // else, and its output stays idle for the slot.
  logic       [     VC_W-1:0] final_vc   [NUM_PORTS];
  logic       [NUM_PORTS-1:0] final_outs [NUM_PORTS];
  logic       [NUM_PORTS-1:0] final_last;
  conn_t                      final_conn [NUM_PORTS];
  win_entry_t                 final_word [NUM_PORTS];

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      logic [NUM_PORTS-1:0] owed;
      logic [NUM_PORTS-1:0] usable;

      final_vc[i] = iter1_q[i].valid ? iter1_q[i].vc : match2[i].vc;
      final_conn[i] = conn[i][final_vc[i]];
      final_word[i] = win0[i][final_vc[i]];
      owed = owed_now[i][final_vc[i]];
      usable = iter1_q[i].valid ? iter1_q[i].outs & req_now[i][final_vc[i]] : '0;
      final_outs[i] = usable | match2[i].outs;
      final_last[i] = final_outs[i] != '0 && (owed & ~final_outs[i]) == '0;

      xsch_ibuf_rd_s5[i].valid = final_outs[i] != '0;
      xsch_ibuf_rd_s5[i].vc = final_vc[i];
      xsch_ibuf_rd_s5[i].addr = final_word[i].desc.addr;
      xsch_ibuf_rd_s5[i].last = final_last[i];

      xsch_conn_done_s5[i].valid = final_last[i] && final_word[i].desc.tail;
      xsch_conn_done_s5[i].vc = final_vc[i];

      for (int v = 0; v < NUM_VCS; v++) begin
        served_d[i][v] = served_q[i][v];
        if (final_outs[i] != '0 && final_vc[i] == VC_W'(v)) begin
          served_d[i][v] = final_last[i] ? '0 : served_q[i][v] | final_outs[i];
        end
      end
    end
  end

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      out_grant_t word_grant;
      word_grant      = '0;
      word_grant.kind = SLOT_IDLE;
      charge_valid[j] = 1'b0;
      charge_vc[j]    = '0;
      charge[j]       = '0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (final_outs[i][j]) begin
          word_grant.valid = 1'b1;
          word_grant.kind = SLOT_WORD;
          word_grant.in_port = PORT_W'(i);
          word_grant.in_vc = final_vc[i];
          word_grant.out_vc = final_conn[i].out_vc[j];
          word_grant.head = final_word[i].desc.head;
          word_grant.tail = final_word[i].desc.tail;
          word_grant.tail_past0 = final_word[i].desc.tail_past0;
          word_grant.del = final_conn[i].del_mask[j];
          charge_valid[j] = 1'b1;
          charge_vc[j] = final_conn[i].out_vc[j];
          charge[j] = word_charge(
            final_word[i].desc.head,
            final_word[i].desc.tail,
            final_word[i].desc.tail_past0,
            final_conn[i].del_mask[j]
          );
        end
      end

      xsch_conn_release_s5[j].valid = word_grant.valid && word_grant.tail;
      xsch_conn_release_s5[j].out_vc = word_grant.out_vc;

      eep_grant[j] = !hold[j] && eep_ready[j];
      if (hold[j]) begin
        grant_d[j]      = grant_q[j];
        grant_d[j].kind = SLOT_SECOND;
      end else if (eep_ready[j]) begin
        grant_d[j]        = '0;
        grant_d[j].valid  = 1'b1;
        grant_d[j].kind   = SLOT_EEP;
        grant_d[j].out_vc = eep_vc[j];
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
  // Registers
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          served_q[i][v] <= '0;
        end
        iter1_q[i]     <= '0;
        iter1_out_q[i] <= '0;
        vc_prio_q[i]   <= '0;
        out_prio_q[i]  <= '0;
        grant_q[i]     <= '0;
      end
    end else begin
      served_q    <= served_d;
      iter1_q     <= match1;
      iter1_out_q <= iter1_out_d;
      vc_prio_q   <= vc_prio_d;
      out_prio_q  <= out_prio_d;
      grant_q     <= grant_d;
    end
  end

endmodule
