// ============================================================================
// grm_xsch_chk.sv : matcher slot, credit and delivery invariants
// ============================================================================

module grm_xsch_chk
  import grm_pkg::*;
  import grm_sched_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input out_grant_t                                   grant_d    [NUM_PORTS],
    input logic          [NUM_PORTS-1:0]                usable     [NUM_PORTS],
    input logic          [NUM_PORTS-1:0]                final_outs [NUM_PORTS],
    input logic          [NUM_PORTS-1:0]                final_dead [NUM_PORTS],
    input conn_t         [NUM_PORTS-1:0][  NUM_VCS-1:0] conn_xsch_conn,
    input win_entry_t    [NUM_PORTS-1:0][  NUM_VCS-1:0] ibuf_xsch_win0,
    input logic          [NUM_PORTS-1:0][NUM_BANKS-1:0] ibuf_xsch_bank_veto,
    input logic          [NUM_PORTS-1:0][  NUM_VCS-1:0] codec_xsch_credit,
    input logic          [NUM_PORTS-1:0][  NUM_VCS-1:0] txp_xsch_credit_return,
    input logic          [NUM_PORTS-1:0]                port_up,
    input close_branch_t [NUM_PORTS-1:0]                tmo_xsch_close,
    input src_abort_t    [NUM_PORTS-1:0]                tmo_xsch_abort,
    input rd_grant_t     [NUM_PORTS-1:0]                xsch_ibuf_rd_s5,
    input release_t      [NUM_PORTS-1:0]                xsch_conn_release_s5,
    input conn_done_t    [NUM_PORTS-1:0]                xsch_conn_done_s5,
    input out_grant_t    [NUM_PORTS-1:0]                xsch_xbar_grant_s5,
    input logic          [NUM_PORTS-1:0][  NUM_VCS-1:0] xsch_tmo_sink_run
);

  // Credits a slot takes when it is granted. A deleted tail past byte 0 takes
  // one now and one with its second word.
  function automatic int unsigned slot_words(out_grant_t grant);
    if (!grant.valid) return 0;
    unique case (grant.kind)
      SLOT_WORD:   return (grant.del && grant.head && !grant.tail) ? 0 : 1;
      SLOT_SECOND: return 1;
      SLOT_EEP:    return 1;
      default:     return 0;
    endcase
  endfunction

  function automatic logic owes_second(out_grant_t grant);
    return grant.valid && grant.kind == SLOT_WORD && grant.del && !grant.head && grant.tail &&
           grant.tail_past0;
  endfunction

  // ==========================================================================
  // Reference state
  // ==========================================================================
  // The grant register shows the final stage one cycle late, so the model
  // charges a cycle after the matcher does. The credit the matcher saw is the
  // model count less the credits that arrived in the cycle before.
  int                          model_credit       [NUM_PORTS] [  NUM_VCS];
  int                          arrived_prev       [NUM_PORTS] [  NUM_VCS];
  int                          eep_owed           [NUM_PORTS] [  NUM_VCS];
  logic                        second_owed        [NUM_PORTS] [  NUM_VCS];
  logic       [ NUM_PORTS-1:0] dropped            [NUM_PORTS] [  NUM_VCS];
  logic       [ NUM_PORTS-1:0] dead_prev          [NUM_PORTS];
  logic       [   NUM_VCS-1:0] closing            [NUM_PORTS];
  logic       [   NUM_VCS-1:0] sink_closing       [NUM_PORTS];
  logic       [   NUM_VCS-1:0] named              [NUM_PORTS];
  rd_grant_t                   rd_prev            [NUM_PORTS];
  conn_t                       conn_prev          [NUM_PORTS] [  NUM_VCS];
  logic       [ NUM_PORTS-1:0] delivered          [NUM_PORTS] [  NUM_VCS];
  logic                        win0_valid_prev    [NUM_PORTS] [  NUM_VCS];
  logic       [BUF_ADDR_W-1:0] win0_addr_prev     [NUM_PORTS] [  NUM_VCS];
  logic                        popped_prev        [NUM_PORTS] [  NUM_VCS];
  logic       [BUF_ADDR_W-1:0] popped_addr_prev   [NUM_PORTS] [  NUM_VCS];
  logic                        live               [NUM_PORTS] [BUF_WORDS];
  out_grant_t                  grant_prev         [NUM_PORTS];

  // ==========================================================================
  // Checks of one cycle
  // ==========================================================================
  logic                        err_no_credit;
  logic                        err_negative;
  logic                        err_second_order;
  logic                        err_second_stray;
  logic                        err_eep_stray;
  logic                        err_eep_order;
  logic                        err_eep_early;
  logic                        err_eep_overflow;
  logic                        err_abort_read;
  logic                        err_unread;
  logic                        err_branch;
  logic                        err_twice;
  logic                        err_lost;
  logic                        err_idle_read;
  logic                        err_double_free;
  logic                        err_stale_window;
  logic                        err_veto;
  logic                        err_release;
  logic                        err_done;
  logic                        err_run_tail;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] sink_run_prev;

  logic                        fresh              [NUM_PORTS] [  NUM_VCS];

  // Output VCs closed in this cycle: a sink close, and every branch of an
  // aborted input VC whose port is up and was not cut during the packet.
  // A sink close also cuts the current connection that names the output VC.
  always_comb begin
    for (int q = 0; q < NUM_PORTS; q++) begin
      sink_closing[q] = '0;
      named[q]        = '0;
      if (tmo_xsch_close[q].valid) sink_closing[q][tmo_xsch_close[q].out_vc] = 1'b1;
      closing[q] = sink_closing[q];
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        conn_t c;
        c = conn_xsch_conn[i][v];
        for (int q = 0; q < NUM_PORTS; q++) begin
          if (c.valid && c.branches[q]) named[q][c.out_vc[q]] = 1'b1;
        end
      end
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      conn_t c;
      c = conn_xsch_conn[i][tmo_xsch_abort[i].vc];
      if (tmo_xsch_abort[i].valid && c.valid) begin
        for (int q = 0; q < NUM_PORTS; q++) begin
          if (c.branches[q] && port_up[q] && !dropped[i][tmo_xsch_abort[i].vc][q]) begin
            closing[q][c.out_vc[q]] = 1'b1;
          end
        end
      end
    end
  end

  // A word becomes live when it first shows at the head of its window. The
  // buffer also moves a window on by itself when it spills a packet.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        fresh[i][v] = ibuf_xsch_win0[i][v].valid &&
                      (!win0_valid_prev[i][v] || popped_prev[i][v] ||
                       ibuf_xsch_win0[i][v].desc.addr != win0_addr_prev[i][v]);
      end
    end
  end

  always_comb begin
    err_no_credit      = 1'b0;
    err_negative       = 1'b0;
    err_second_order   = 1'b0;
    err_second_stray   = 1'b0;
    err_eep_stray      = 1'b0;
    err_eep_order      = 1'b0;
    err_eep_early      = 1'b0;
    err_eep_overflow   = 1'b0;
    err_abort_read     = 1'b0;
    err_unread         = 1'b0;
    err_branch         = 1'b0;
    err_twice          = 1'b0;
    err_lost           = 1'b0;
    err_idle_read      = 1'b0;
    err_double_free    = 1'b0;
    err_stale_window   = 1'b0;
    err_veto           = 1'b0;
    err_release        = 1'b0;
    err_done           = 1'b0;
    err_run_tail       = 1'b0;

    // Output slots
    for (int q = 0; q < NUM_PORTS; q++) begin
      out_grant_t g;
      int         i;
      g = xsch_xbar_grant_s5[q];
      if (g.valid && g.kind == SLOT_SECOND && !second_owed[q][g.out_vc]) err_second_stray = 1'b1;
      if (g.valid && g.kind == SLOT_EEP && eep_owed[q][g.out_vc] == 0) err_eep_stray = 1'b1;
      if (g.valid && g.kind == SLOT_EEP && second_owed[q][g.out_vc]) err_eep_early = 1'b1;
      if (g.valid && g.kind == SLOT_WORD && second_owed[q][g.out_vc]) err_second_order = 1'b1;
      if (g.valid && g.kind == SLOT_WORD && eep_owed[q][g.out_vc] != 0) err_eep_order = 1'b1;

      // The slot shown now was granted while the sink run register held
      // sink_run_prev, and a close of that run would arrive now. The slot
      // must not have ended the packet on that output VC.
      if (g.valid && sink_run_prev[q][g.out_vc] &&
          (g.kind == SLOT_SECOND || (g.kind == SLOT_WORD && g.tail))) begin
        err_run_tail = 1'b1;
      end

      i = int'(g.in_port);
      if (g.valid && g.kind == SLOT_WORD) begin
        if (i >= NUM_PORTS || !rd_prev[i].valid || rd_prev[i].vc != g.in_vc) begin
          err_unread = 1'b1;
        end else if (!conn_prev[i][g.in_vc].branches[q] ||
                     conn_prev[i][g.in_vc].out_vc[q] != g.out_vc ||
                     conn_prev[i][g.in_vc].del_mask[q] != g.del) begin
          err_branch = 1'b1;
        end
      end
      if (g.valid && model_credit[q][g.out_vc] - arrived_prev[q][g.out_vc] < int'(slot_words(g))) begin
        err_no_credit = 1'b1;
      end
    end

    for (int q = 0; q < NUM_PORTS; q++) begin
      for (int w = 0; w < NUM_VCS; w++) begin
        if (model_credit[q][w] < 0) err_negative = 1'b1;
        if (eep_owed[q][w] >= 2 ** EEP_CNT_W) err_eep_overflow = 1'b1;
      end
    end

    // Each read reaches each branch once, and the last read all of them.
    // Branches cut by port down take the word without a slot.
    for (int i = 0; i < NUM_PORTS; i++) begin
      logic [NUM_PORTS-1:0] outs;
      logic [NUM_PORTS-1:0] sent;
      outs = '0;
      for (int q = 0; q < NUM_PORTS; q++) begin
        if (xsch_xbar_grant_s5[q].valid && xsch_xbar_grant_s5[q].kind == SLOT_WORD &&
            xsch_xbar_grant_s5[q].in_port == PORT_W'(i)) begin
          outs[q] = 1'b1;
        end
      end
      sent = delivered[i][rd_prev[i].vc] | outs | dead_prev[i];
      if (rd_prev[i].valid) begin
        // A read without an output frees a word that every branch left has
        if (outs == '0 && dead_prev[i] == '0 &&
            !(rd_prev[i].last && (conn_prev[i][rd_prev[i].vc].branches & ~sent) == '0)) begin
          err_idle_read = 1'b1;
        end
        if ((delivered[i][rd_prev[i].vc] & outs) != '0) err_twice = 1'b1;
        if (rd_prev[i].last && (conn_prev[i][rd_prev[i].vc].branches & ~sent) != '0) begin
          err_lost = 1'b1;
        end
      end
    end

    // Buffer words and windows
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (xsch_ibuf_rd_s5[i].valid && tmo_xsch_abort[i].valid &&
          tmo_xsch_abort[i].vc == xsch_ibuf_rd_s5[i].vc) begin
        err_abort_read = 1'b1;
      end
      if (xsch_ibuf_rd_s5[i].valid) begin
        if (ibuf_xsch_bank_veto[i][xsch_ibuf_rd_s5[i].addr[0]]) err_veto = 1'b1;
        if (xsch_ibuf_rd_s5[i].last && !live[i][xsch_ibuf_rd_s5[i].addr] &&
            !(fresh[i][xsch_ibuf_rd_s5[i].vc] &&
              ibuf_xsch_win0[i][xsch_ibuf_rd_s5[i].vc].desc.addr == xsch_ibuf_rd_s5[i].addr)) begin
          err_double_free = 1'b1;
        end
      end
      for (int v = 0; v < NUM_VCS; v++) begin
        if (popped_prev[i][v] && ibuf_xsch_win0[i][v].valid &&
            ibuf_xsch_win0[i][v].desc.addr == popped_addr_prev[i][v]) begin
          err_stale_window = 1'b1;
        end
      end
      if (xsch_conn_done_s5[i].valid &&
          !(xsch_ibuf_rd_s5[i].valid && xsch_ibuf_rd_s5[i].last &&
            xsch_ibuf_rd_s5[i].vc == xsch_conn_done_s5[i].vc &&
            ibuf_xsch_win0[i][xsch_ibuf_rd_s5[i].vc].desc.tail)) begin
        err_done = 1'b1;
      end
    end

    for (int q = 0; q < NUM_PORTS; q++) begin
      logic found;
      found = 1'b0;
      if (xsch_conn_release_s5[q].valid) begin
        for (int i = 0; i < NUM_PORTS; i++) begin
          if (xsch_ibuf_rd_s5[i].valid && ibuf_xsch_win0[i][xsch_ibuf_rd_s5[i].vc].desc.tail &&
              conn_xsch_conn[i][xsch_ibuf_rd_s5[i].vc].branches[q] &&
              conn_xsch_conn[i][xsch_ibuf_rd_s5[i].vc].out_vc[q] ==
              xsch_conn_release_s5[q].out_vc) begin
            found = 1'b1;
          end
        end
        if (!found) err_release = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Reference state update
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sink_run_prev <= '0;
    end else begin
      sink_run_prev <= xsch_tmo_sink_run;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_PORTS; q++) begin
        for (int w = 0; w < NUM_VCS; w++) begin
          model_credit[q][w] <= 0;
          arrived_prev[q][w] <= 0;
          eep_owed[q][w]     <= 0;
          second_owed[q][w]  <= 1'b0;
        end
      end
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          conn_prev[i][v]        <= '0;
          dropped[i][v]          <= '0;
          delivered[i][v]        <= '0;
          win0_valid_prev[i][v]  <= 1'b0;
          win0_addr_prev[i][v]   <= '0;
          popped_prev[i][v]      <= 1'b0;
          popped_addr_prev[i][v] <= '0;
        end
        for (int a = 0; a < BUF_WORDS; a++) begin
          live[i][a] <= 1'b0;
        end
        rd_prev[i]    <= '0;
        grant_prev[i] <= '0;
        dead_prev[i]  <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_PORTS; q++) begin
        for (int w = 0; w < NUM_VCS; w++) begin
          int         arriving;
          int         next;
          int         eeps;
          logic       this_vc;
          logic       second;
          logic       dropped_second;
          out_grant_t g;
          g        = xsch_xbar_grant_s5[q];
          this_vc  = g.valid && g.out_vc == VC_W'(w);
          arriving = int'(codec_xsch_credit[q][w]) + int'(txp_xsch_credit_return[q][w]);
          next     = model_credit[q][w] + arriving;
          if (this_vc) next = next - int'(slot_words(g));
          if (!port_up[q]) next = 0;
          model_credit[q][w] <= next;
          arrived_prev[q][w] <= port_up[q] ? arriving : 0;

          // The grant register shows last cycle's final stage, so this
          // cycle's closes meet the owed words after that slot. A sink close
          // drops the second word it finds owed and ends its packet with an
          // EEP, and owes another when it also cuts a new owner.
          eeps   = eep_owed[q][w] - int'(this_vc && g.kind == SLOT_EEP);
          second = (second_owed[q][w] && !(this_vc && g.kind == SLOT_SECOND)) ||
                   (this_vc && owes_second(g));
          dropped_second = sink_closing[q][w] && second;
          if (closing[q][w]) eeps = eeps + 1 + int'(dropped_second && named[q][w]);
          if (!port_up[q]) begin
            eep_owed[q][w]    <= 0;
            second_owed[q][w] <= 1'b0;
          end else begin
            eep_owed[q][w]    <= eeps;
            second_owed[q][w] <= second && !dropped_second;
          end
        end
      end

      for (int i = 0; i < NUM_PORTS; i++) begin
        if (rd_prev[i].valid) begin
          logic [NUM_PORTS-1:0] outs;
          outs = '0;
          for (int q = 0; q < NUM_PORTS; q++) begin
            if (xsch_xbar_grant_s5[q].valid && xsch_xbar_grant_s5[q].kind == SLOT_WORD &&
                xsch_xbar_grant_s5[q].in_port == PORT_W'(i)) begin
              outs[q] = 1'b1;
            end
          end
          delivered[i][rd_prev[i].vc] <= rd_prev[i].last ? '0 : delivered[i][rd_prev[i].vc] | outs;
        end

        // A spill moves the window on without a read, so the branches a
        // spilled word reached are forgotten once it has left the window
        for (int v = 0; v < NUM_VCS; v++) begin
          if (!ibuf_xsch_win0[i][v].valid || fresh[i][v]) delivered[i][v] <= '0;
        end

        for (int v = 0; v < NUM_VCS; v++) begin
          logic popping;
          popping = xsch_ibuf_rd_s5[i].valid && xsch_ibuf_rd_s5[i].last &&
                    xsch_ibuf_rd_s5[i].vc == VC_W'(v);
          if (fresh[i][v]) begin
            live[i][ibuf_xsch_win0[i][v].desc.addr] <= 1'b1;
          end
          if (popping) live[i][xsch_ibuf_rd_s5[i].addr] <= 1'b0;
          win0_valid_prev[i][v]  <= ibuf_xsch_win0[i][v].valid;
          win0_addr_prev[i][v]   <= ibuf_xsch_win0[i][v].desc.addr;
          popped_prev[i][v]      <= popping;
          popped_addr_prev[i][v] <= xsch_ibuf_rd_s5[i].addr;
        end
      end

      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          logic ending;
          ending = xsch_conn_done_s5[i].valid && xsch_conn_done_s5[i].vc == VC_W'(v);
          conn_prev[i][v] <= conn_xsch_conn[i][v];
          if (!conn_xsch_conn[i][v].valid || ending ||
              (tmo_xsch_abort[i].valid && tmo_xsch_abort[i].vc == VC_W'(v))) begin
            dropped[i][v] <= '0;
          end else begin
            dropped[i][v] <= dropped[i][v] | (conn_xsch_conn[i][v].branches & ~port_up);
          end
        end
        dead_prev[i] <= conn_xsch_conn[i][xsch_ibuf_rd_s5[i].vc].branches &
                        (dropped[i][xsch_ibuf_rd_s5[i].vc] | ~port_up);
        rd_prev[i]    <= xsch_ibuf_rd_s5[i];
        grant_prev[i] <= xsch_xbar_grant_s5[i];
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) !err_no_credit)
  else $error("word granted without the credits it needs");
  a_negative :
  assert property (@(posedge clk) disable iff (!rst_n) !err_negative)
  else $error("credit count below zero without an owed EEP");
  a_second_order :
  assert property (@(posedge clk) disable iff (!rst_n) !err_second_order)
  else $error("word sent on an output VC ahead of the second word it owes");
  a_second_stray :
  assert property (@(posedge clk) disable iff (!rst_n) !err_second_stray)
  else $error("second slot without a deleted tail before it");
  a_eep :
  assert property (@(posedge clk) disable iff (!rst_n) !err_eep_stray)
  else $error("EEP slot on an output VC that owes none");
  a_eep_order :
  assert property (@(posedge clk) disable iff (!rst_n) !err_eep_order)
  else $error("word sent on an output VC ahead of the EEP it owes");
  a_eep_early :
  assert property (@(posedge clk) disable iff (!rst_n) !err_eep_early)
  else $error("EEP sent on an output VC ahead of the second word it owes");
  a_eep_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !err_eep_overflow)
  else $error("more EEPs owed on an output VC than the matcher can count");
  a_abort_read :
  assert property (@(posedge clk) disable iff (!rst_n) !err_abort_read)
  else $error("word read from an input VC in the cycle of its abort");
  a_unread :
  assert property (@(posedge clk) disable iff (!rst_n) !err_unread)
  else $error("output slot carries a word its input did not read");
  a_branch :
  assert property (@(posedge clk) disable iff (!rst_n) !err_branch)
  else $error("word sent outside its connection");
  a_twice :
  assert property (@(posedge clk) disable iff (!rst_n) !err_twice)
  else $error("word sent twice to one branch");
  a_lost :
  assert property (@(posedge clk) disable iff (!rst_n) !err_lost)
  else $error("word freed before reaching every branch");
  a_idle_read :
  assert property (@(posedge clk) disable iff (!rst_n) !err_idle_read)
  else $error("word read for no output");
  a_free :
  assert property (@(posedge clk) disable iff (!rst_n) !err_double_free)
  else $error("word freed twice");
  a_window :
  assert property (@(posedge clk) disable iff (!rst_n) !err_stale_window)
  else $error("window still shows a freed word");
  a_veto :
  assert property (@(posedge clk) disable iff (!rst_n) !err_veto)
  else $error("read granted from a vetoed bank");
  a_release :
  assert property (@(posedge clk) disable iff (!rst_n) !err_release)
  else $error("output VC released without its tail");
  a_done :
  assert property (@(posedge clk) disable iff (!rst_n) !err_done)
  else $error("packet done without its tail freed");
  a_run_tail :
  assert property (@(posedge clk) disable iff (!rst_n) !err_run_tail)
  else $error("packet ended on an output VC whose sink timer was running");

  // ==========================================================================
  // Cover points
  // ==========================================================================
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] cover_second_iteration;
  logic [NUM_PORTS-1:0]              cover_close_with_tail;
  logic [NUM_PORTS-1:0]              cover_close_after_tail;
  logic [NUM_PORTS-1:0]              cover_eep_granted;
  logic [NUM_PORTS-1:0]              cover_branch_dead;

  // A word grant comes from iteration 2 when iteration 1 left its output
  // unmatched. A close races a tail granted in its cycle or the cycle before.
  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      logic word;
      word = grant_d[j].valid && grant_d[j].kind == SLOT_WORD;
      for (int w = 0; w < NUM_VCS; w++) begin
        cover_second_iteration[j][w] = word && grant_d[j].out_vc == VC_W'(w) &&
                                       !usable[grant_d[j].in_port][j];
      end
      cover_close_with_tail[j] = tmo_xsch_close[j].valid && word && grant_d[j].tail &&
                                 grant_d[j].out_vc == tmo_xsch_close[j].out_vc;
      cover_close_after_tail[j] = tmo_xsch_close[j].valid && xsch_xbar_grant_s5[j].valid &&
                                  xsch_xbar_grant_s5[j].kind == SLOT_WORD &&
                                  xsch_xbar_grant_s5[j].tail &&
                                  xsch_xbar_grant_s5[j].out_vc == tmo_xsch_close[j].out_vc;
      cover_eep_granted[j] = grant_d[j].valid && grant_d[j].kind == SLOT_EEP;
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      cover_branch_dead[i] = (final_outs[i] & final_dead[i]) != '0 &&
                             (final_outs[i] & ~final_dead[i]) != '0;
    end
  end

  // The cover points of a generate loop are merged into one by the simulator,
  // so every port and every VC index of the full build has a point of its own
  logic [NUM_PORTS-1:0] cover_second_port;
  logic [  NUM_VCS-1:0] cover_second_vc;

  always_comb begin
    cover_second_vc = '0;
    for (int j = 0; j < NUM_PORTS; j++) begin
      cover_second_port[j] = cover_second_iteration[j] != '0;
      cover_second_vc      = cover_second_vc | cover_second_iteration[j];
    end
  end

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

  c_close_with_tail :
  cover property (@(posedge clk) disable iff (!rst_n) cover_close_with_tail != '0);
  c_close_after_tail :
  cover property (@(posedge clk) disable iff (!rst_n) cover_close_after_tail != '0);
  c_eep_granted :
  cover property (@(posedge clk) disable iff (!rst_n) cover_eep_granted != '0);
  c_branch_dead_in_packet :
  cover property (@(posedge clk) disable iff (!rst_n) cover_branch_dead != '0);

endmodule
