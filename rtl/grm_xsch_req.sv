// ============================================================================
// grm_xsch_req.sv : matcher requests of one input port
// ============================================================================

module grm_xsch_req
  import grm_pkg::*;
  import grm_sched_pkg::*;
(
    // Registered state of the port's VCs
    input conn_t                      cur       [  NUM_VCS],
    input conn_t                      next      [  NUM_VCS],
    input win_entry_t [WIN_DEPTH-1:0] win       [  NUM_VCS],
    input logic       [  NUM_VCS-1:0] more,
    input logic       [NUM_PORTS-1:0] served    [  NUM_VCS],
    input logic       [  NUM_VCS-1:0] open,
    input logic       [  NUM_VCS-1:0] done,

    // Grants in flight and the requests of the previous match, of which
    // the flags that shape the next request are read
    // verilator lint_off UNUSEDSIGNAL
    input in_grant_t                 first,
    input fin_grant_t                final_grant,
    input req_rec_t                  prev_rec [NUM_VCS],
    // verilator lint_on UNUSEDSIGNAL

    // Grants in flight by VC, registered with them: the grant stands, and
    // it is the word's last delivery
    input logic [NUM_VCS-1:0] first_hit,
    input logic [NUM_VCS-1:0] first_word,
    input logic [NUM_VCS-1:0] final_hit,
    input logic [NUM_VCS-1:0] final_word,

    // Output and buffer state
    input logic [NUM_PORTS-1:0] port_up,
    input logic [  NUM_VCS-1:0] ovc_ge1  [NUM_PORTS],
    input logic [  NUM_VCS-1:0] ovc_ge2  [NUM_PORTS],
    input logic [  NUM_VCS-1:0] ovc_ge3  [NUM_PORTS],
    input logic [  NUM_VCS-1:0] ovc_owed [NUM_PORTS],
    input logic [NUM_BANKS-1:0] bank_veto,
    input logic [NUM_PORTS-1:0] out_block,

    output req_rec_t                 rec       [  NUM_VCS],
    output logic                     pop_valid,
    output logic     [     VC_W-1:0] pop_vc,
    output logic     [  NUM_VCS-1:0] starved   [NUM_PORTS],
    output logic     [  NUM_VCS-1:0] src_run
);

  // ==========================================================================
  // Grants in flight
  // ==========================================================================
  // The words and branches that the grants in flight take are counted from
  // the VC's committed state. A grant of iteration 1 is always for the
  // record its VC made in the last match. A VC is pending when its request
  // of the last match may still win that match's second iteration, which
  // runs in this cycle: it asked, and its input won nothing in iteration 1.
  // Whether iteration 1 took the outputs it asked for is left out, to keep
  // the gathering of those outputs off the requests.
  logic [NUM_VCS-1:0] pending;

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      pending[v] = !first.valid && prev_rec[v].req != '0;
    end
  end

  // ==========================================================================
  // Credit flags of both connections
  // ==========================================================================
  // The output VCs of the current and the next connection are looked up
  // from registers, so the grants in flight only choose between them
  typedef struct packed {
    logic [NUM_PORTS-1:0] ge1;
    logic [NUM_PORTS-1:0] ge2;
    logic [NUM_PORTS-1:0] ge3;
    logic [NUM_PORTS-1:0] owed;
  } ovc_flags_t;

  ovc_flags_t cur_flags [NUM_VCS];
  ovc_flags_t next_flags[NUM_VCS];

  // Per window position: the bank of the word is free to read, and the word
  // and the one after it are body words that the bank rule lets through
  logic [WIN_DEPTH-2:0] bank_free[NUM_VCS];
  logic [WIN_DEPTH-2:0] body_pair[NUM_VCS];

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int k = 0; k < WIN_DEPTH - 1; k++) begin
        bank_free[v][k] = !bank_veto[win[v][k].desc.addr[0]];
        body_pair[v][k] = (win[v][k].valid && !win[v][k].desc.head && !win[v][k].desc.tail) &&
                          (win[v][k+1].valid && !win[v][k+1].desc.head &&
                           !win[v][k+1].desc.tail) &&
                          !bank_veto[win[v][k+1].desc.addr[0]];
      end
    end
  end

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        cur_flags[v].ge1[j]   = ovc_ge1[j][cur[v].out_vc[j]];
        cur_flags[v].ge2[j]   = ovc_ge2[j][cur[v].out_vc[j]];
        cur_flags[v].ge3[j]   = ovc_ge3[j][cur[v].out_vc[j]];
        cur_flags[v].owed[j]  = ovc_owed[j][cur[v].out_vc[j]];
        next_flags[v].ge1[j]  = ovc_ge1[j][next[v].out_vc[j]];
        next_flags[v].ge2[j]  = ovc_ge2[j][next[v].out_vc[j]];
        next_flags[v].ge3[j]  = ovc_ge3[j][next[v].out_vc[j]];
        next_flags[v].owed[j] = ovc_owed[j][next[v].out_vc[j]];
      end
    end
  end

  // ==========================================================================
  // Word and connection of each VC's request
  // ==========================================================================
  logic  [NUM_PORTS-1:0] owed     [NUM_VCS];
  logic  [NUM_PORTS-1:0] word_chg [NUM_VCS];
  logic  [NUM_PORTS-1:0] word_sec [NUM_VCS];
  logic  [NUM_PORTS-1:0] ready    [NUM_VCS];
  logic  [NUM_PORTS-1:0] ready_early[NUM_VCS];
  logic  [NUM_PORTS-1:0] hungry   [NUM_VCS];
  logic  [  NUM_VCS-1:0] active;
  logic  [  NUM_VCS-1:0] steady;
  logic  [  NUM_VCS-1:0] word_free;
  win_entry_t            word     [NUM_VCS];
  win_entry_t            word_next[NUM_VCS];
  conn_t                 conn     [NUM_VCS];

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      logic                 final_pkt;
      logic                 first_pkt;
      logic                 switched;
      logic                 twice;
      logic [          1:0] index;
      logic [NUM_PORTS-1:0] taken;
      logic                 opened;

      ovc_flags_t           flags;

      final_pkt  = final_word[v] && final_grant.tail;
      first_pkt  = first_word[v] && prev_rec[v].tail;
      switched   = done[v] || final_pkt || first_pkt;
      twice      = (done[v] && (final_pkt || first_pkt)) || (final_pkt && first_pkt);
      index      = 2'(final_word[v]) + 2'(first_word[v]);

      // Branches served, with the grants in flight
      taken  = served[v];
      opened = open[v];
      if (final_hit[v]) begin
        taken  = final_word[v] ? '0 : taken | final_grant.grant.outs;
        opened = final_pkt ? 1'b0 : opened || final_grant.head;
      end
      if (first_hit[v]) begin
        taken  = first_word[v] ? '0 : taken | first.outs;
        opened = first_pkt ? 1'b0 : opened || prev_rec[v].head;
      end

      conn[v]      = switched ? next[v] : cur[v];
      flags        = switched ? next_flags[v] : cur_flags[v];
      word[v]      = win[v][index];
      word_next[v] = win[v][2'(index+2'd1)];
      active[v]    = conn[v].valid && word[v].valid && !twice &&
                     (opened || word[v].desc.head);
      owed[v]      = active[v] ? conn[v].branches & port_up & ~taken : '0;

      // A pending VC of one branch whose next two words are body words
      // asks for whichever of them the second iteration leaves next. Such a
      // VC has no grant of iteration 1 in flight, and a unicast word leaves
      // no branch served. The open packet is taken from the register, which
      // only leaves out a VC whose head is in flight.
      steady[v]    = !cur[v].mcast && !switched && open[v] && body_pair[v][index];
      word_free[v] = bank_free[v][index];

      for (int j = 0; j < NUM_PORTS; j++) begin
        logic [     1:0] flight;
        logic            avail;
        logic            none;
        logic            held;
        flight         = 2'(final_hit[v] && final_grant.chg[j]) +
                         2'(first_hit[v] && first.outs[j] && prev_rec[v].chg[j]);
        avail          = flight == 2'd0 ? flags.ge1[j] :
                         flight == 2'd1 ? flags.ge2[j] : flags.ge3[j];
        none           = !flags.ge1[j];
        held           = flags.owed[j] || (final_hit[v] && final_grant.sec[j]) ||
                         (first_hit[v] && first.outs[j] && prev_rec[v].sec[j]);
        word_chg[v][j] = word_charge(word[v].desc.head, word[v].desc.tail,
                                     word[v].desc.tail_past0, conn[v].del_mask[j]) != '0;
        word_sec[v][j] = word_second(word[v].desc.head, word[v].desc.tail,
                                     word[v].desc.tail_past0, conn[v].del_mask[j]);
        ready[v][j]    = !held && (!word_chg[v][j] || avail);
        ready_early[v][j] = !held && (flight == 2'd0 ? flags.ge2[j] : flags.ge3[j]);
        hungry[v][j]   = (word_chg[v][j] || held) && none;
      end
    end
  end

  // ==========================================================================
  // Pop of a word whose last owed branch was closed
  // ==========================================================================
  // Such a word has reached every branch left but has no grant to free it,
  // so it takes the port's slot for a pop of its own. A VC that asked in the
  // last match may still win its second iteration and is left alone. A
  // tail, and a word with no branch left up, are left to the spill that the
  // allocator starts once every branch has ended.
  logic [NUM_VCS-1:0] closed_word;
  logic [NUM_VCS-1:0] closed_pick;

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      closed_word[v] = ((cur[v].valid && !done[v]) && (!first_hit[v] && !final_hit[v])) &&
                       ((prev_rec[v].req == '0 && win[v][0].valid) && (!win[v][0].desc.tail && served[v] != '0)) &&
                       ((cur[v].branches & port_up) != '0 &&
                        (cur[v].branches & port_up & ~served[v]) == '0);
    end
    closed_pick = closed_word & (~closed_word + NUM_VCS'(1));
  end

  assign pop_valid = closed_word != '0;
  assign pop_vc    = vc_of_onehot(closed_pick);

  // ==========================================================================
  // Requests
  // ==========================================================================
  // The requests leave without the port's pop, which the matcher applies
  // after them
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      logic                 plain;
      logic                 early;
      logic [NUM_PORTS-1:0] open_out;
      plain             = word_free[v] && !pending[v];
      early             = (word_free[v] && pending[v]) && steady[v];
      open_out          = owed[v] & ~out_block;
      rec[v].req        = open_out & (({NUM_PORTS{plain}} & ready[v]) |
                                      ({NUM_PORTS{early}} & ready_early[v]));
      rec[v].early      = pending[v];
      rec[v].addr       = word[v].desc.addr;
      rec[v].addr_next  = word_next[v].desc.addr;
      rec[v].head       = word[v].desc.head;
      rec[v].tail       = word[v].desc.tail;
      rec[v].tail_past0 = word[v].desc.tail_past0;
      rec[v].owed       = owed[v];
      rec[v].chg        = word_chg[v];
      rec[v].sec        = word_sec[v];
      rec[v].out_vc     = conn[v].out_vc;
      rec[v].del        = conn[v].del_mask;
    end
  end

  // ==========================================================================
  // Timer run conditions
  // ==========================================================================
  // Only the owner of an output VC names it, so the branches starved of
  // credit are gathered per output VC for the sink timers. A word held back
  // behind an owed word runs the timer even when it takes no credit itself
  // (a deleted head), because the owed word ahead of it waits for one. The
  // source timer runs while an open packet has no word that no branch has
  // received, in the window, in flight or behind it. A grant or pop of a
  // word that a branch already holds leaves it running, because it serves a
  // late branch. The accepts and pops being formed now need no term, since
  // a VC whose timer runs has no other word to grant.
  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int w = 0; w < NUM_VCS; w++) begin
        logic [NUM_VCS-1:0] column;
        for (int v = 0; v < NUM_VCS; v++) begin
          column[v] = owed[v][j] && hungry[v][j] && conn[v].out_vc[j] == VC_W'(w);
        end
        starved[j][w] = column != '0;
      end
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      logic fresh;
      fresh      = served[v] == '0 && (win[v][0].valid || first_hit[v] || final_hit[v]);
      src_run[v] = open[v] && cur[v].valid && !done[v] && !fresh && !win[v][1].valid && !more[v];
    end
  end

endmodule
