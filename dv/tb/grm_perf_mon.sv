// ============================================================================
// grm_perf_mon.sv : where buffered words wait in performance runs
// ============================================================================

module grm_perf_mon
  import grm_pkg::*;
  import grm_sched_pkg::*;
  import grm_conn_pkg::*;
  import grm_tb_pkg::*;
(
  input logic                                  clk,
  input logic                                  rst_n,
  input logic       [NUM_PORTS-1:1]            rx_valid,
  input conn_t      [NUM_PORTS-1:0][NUM_VCS-1:0] conn_xsch_conn,
  input conn_t      [NUM_PORTS-1:0][NUM_VCS-1:0] conn_xsch_next,
  input win_entry_t [NUM_PORTS-1:0][NUM_VCS-1:0][WIN_DEPTH-1:0] ibuf_xsch_win,
  input rd_launch_t [NUM_PORTS-1:0]            xsch_ibuf_rd_s6,
  input out_grant_t [NUM_PORTS-1:0]            xsch_xbar_grant_s7
);

  localparam int unsigned HELD_W = BUF_CNT_W + 1;

  // ==========================================================================
  // Run-time switch
  // ==========================================================================
  // +no_perf_mon stops all sampling, which saves run time in long runs that
  // take no figures. A figure asked for while it is off stops the run.
  bit enabled = 1'b1;

  initial enabled = !$test$plusargs("no_perf_mon");

  // ==========================================================================
  // States of an input VC
  // ==========================================================================
  typedef enum int unsigned {
    ST_SENT,
    ST_INPUT_BUSY,
    ST_OUTPUT_BUSY,
    ST_NO_CREDIT,
    ST_MATCHER,
    ST_WINDOW_EMPTY,
    ST_CONN_EMPTY,
    ST_OVC_HELD,
    ST_ALLOC,
    ST_LOOKUP,
    ST_NO_WORD,
    NUM_STATES
  } vc_state_e;

  localparam string STATE_NAME[NUM_STATES] = '{
    "sent",
    "input busy",
    "output busy",
    "no output credit",
    "matcher",
    "window empty",
    "connected empty",
    "output VC held",
    "allocation",
    "lookup",
    "no word"
  };

  // A read-idle cycle is charged to the most advanced VC of its input
  localparam vc_state_e IDLE_ORDER[8] = '{
    ST_MATCHER,
    ST_NO_CREDIT,
    ST_OUTPUT_BUSY,
    ST_WINDOW_EMPTY,
    ST_ALLOC,
    ST_OVC_HELD,
    ST_LOOKUP,
    ST_NO_WORD
  };

  // ==========================================================================
  // Taps below grm_top and into the codec models
  // ==========================================================================
  // Every reference below the top level's nets is made in this section, so a
  // rebuilt unit is re-pointed here alone. The codec state is taken at the
  // falling edge, after each model has chosen its word for the cycle.
  conn_pend_t [NUM_PORTS-1:0][NUM_VCS-1:0]             tap_pend;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0][BUF_CNT_W-1:0] tap_words;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0][HELD_W-1:0] tap_held;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0][HELD_W-1:0] tap_over;
  logic       [NUM_PORTS-1:0][HELD_W-1:0]              tap_share;
  logic       [NUM_PORTS-1:0]                          tap_pool_free;

  bit codec_packet[NUM_PORTS][NUM_VCS];
  bit codec_credit[NUM_PORTS][NUM_VCS];
  bit codec_given [NUM_PORTS][NUM_VCS];
  bit codec_capped[NUM_PORTS];

  assign tap_pend = grm_top.u_conn.req_q;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_buf_tap
    assign tap_words[p]     = grm_top.g_port[p].u_ibuf.u_space.words_q;
    assign tap_held[p]      = grm_top.g_port[p].u_ibuf.u_space.held_q;
    assign tap_over[p]      = grm_top.g_port[p].u_ibuf.u_space.over_q;
    assign tap_share[p]     = grm_top.g_port[p].u_ibuf.u_space.share_limit_q;
    assign tap_pool_free[p] = grm_top.g_port[p].u_ibuf.u_space.pool_free;
  end

  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_codec_tap
    always @(negedge clk) if (enabled) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        codec_packet[p][v] = grm_tb_top.g_codec[p].codec.waiting[v];
        codec_credit[p][v] = grm_tb_top.g_codec[p].codec.held[v] != 0;
        codec_given[p][v]  = grm_tb_top.g_codec[p].codec.given[v] != 0;
      end
      codec_capped[p] = port_ctl(p).pace && grm_tb_top.g_codec[p].codec.pace_budget >= PACE_CAP;
    end
  end

  // ==========================================================================
  // Falling-edge copy of the top-level nets
  // ==========================================================================
  conn_t      snap_conn  [NUM_PORTS][NUM_VCS];
  conn_t      snap_next  [NUM_PORTS][NUM_VCS];
  win_entry_t snap_win0  [NUM_PORTS][NUM_VCS];
  rd_launch_t snap_read  [NUM_PORTS];
  out_grant_t snap_slot  [NUM_PORTS];
  bit         snap_sent  [NUM_PORTS];
  bit         snap_reset;

  always @(negedge clk) if (enabled) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        snap_conn[p][v] = conn_xsch_conn[p][v];
        snap_next[p][v] = conn_xsch_next[p][v];
        snap_win0[p][v] = ibuf_xsch_win[p][v][0];
      end
      snap_read[p] = xsch_ibuf_rd_s6[p];
      snap_slot[p] = xsch_xbar_grant_s7[p];
      snap_sent[p] = p != 0 && rx_valid[p] === 1'b1;
    end
    snap_reset = rst_n !== 1'b1;
  end

  // ==========================================================================
  // Accumulators
  // ==========================================================================
  bit counting = 1'b0;

  longint cycles       [NUM_PORTS];
  longint blocked      [NUM_PORTS];
  longint lost         [NUM_PORTS];
  longint reads        [NUM_PORTS];
  longint read_idle    [NUM_PORTS];
  longint pool_out     [NUM_PORTS];
  longint share_vcs    [NUM_PORTS];
  longint blocked_vcs  [NUM_PORTS][NUM_STATES];
  longint blocked_words[NUM_PORTS][NUM_STATES];
  longint blocked_pool [NUM_PORTS][NUM_STATES];
  longint idle_cause   [NUM_PORTS][NUM_STATES];
  longint vc_starved   [NUM_PORTS][NUM_VCS];
  longint vc_reads     [NUM_PORTS][NUM_VCS];

  function automatic void start();
    if (!enabled) $fatal(1, "performance monitor is off (+no_perf_mon) but a figure was asked for");
    foreach (cycles[p]) begin
      cycles[p]    = 0;
      blocked[p]   = 0;
      lost[p]      = 0;
      reads[p]     = 0;
      read_idle[p] = 0;
      pool_out[p]  = 0;
      share_vcs[p] = 0;
      for (int s = 0; s < NUM_STATES; s++) begin
        blocked_vcs[p][s]   = 0;
        blocked_words[p][s] = 0;
        blocked_pool[p][s]  = 0;
        idle_cause[p][s]    = 0;
      end
      for (int v = 0; v < NUM_VCS; v++) begin
        vc_starved[p][v] = 0;
        vc_reads[p][v]   = 0;
      end
    end
    counting = 1'b1;
  endfunction

  function automatic void stop();
    counting = 1'b0;
  endfunction

  // ==========================================================================
  // Classification
  // ==========================================================================
  // Output VC owners, from the current and next connections of every input VC
  bit          owned      [NUM_PORTS][NUM_VCS];
  int unsigned owner_port [NUM_PORTS][NUM_VCS];
  int unsigned owner_vc   [NUM_PORTS][NUM_VCS];

  function automatic void find_owners();
    foreach (owned[q, w]) owned[q][w] = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int q = 0; q < NUM_PORTS; q++) begin
          if (snap_conn[p][v].valid && snap_conn[p][v].branches[q]) begin
            owned[q][snap_conn[p][v].out_vc[q]]      = 1'b1;
            owner_port[q][snap_conn[p][v].out_vc[q]] = p;
            owner_vc[q][snap_conn[p][v].out_vc[q]]   = v;
          end
          if (snap_next[p][v].valid && snap_next[p][v].branches[q]) begin
            owned[q][snap_next[p][v].out_vc[q]]      = 1'b1;
            owner_port[q][snap_next[p][v].out_vc[q]] = p;
            owner_vc[q][snap_next[p][v].out_vc[q]]   = v;
          end
        end
      end
    end
  endfunction

  function automatic bit held_by_other(int p, int v, int q, int w);
    return owned[q][w] && !(owner_port[q][w] == p && owner_vc[q][w] == v);
  endfunction

  // A waiting multicast needs every branch, the other modes any one port
  function automatic vc_state_e waiting_state(int p, int v);
    conn_pend_t pend;
    int         asked;
    int         taken;
    pend = tap_pend[p][v];
    if (snap_next[p][v].valid) return ST_ALLOC;
    if (!pend.valid || pend.granted || pend.doomed) return ST_LOOKUP;
    asked = 0;
    taken = 0;
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (pend.ports[q]) begin
        asked++;
        if (held_by_other(p, v, q, pend.out_vc[q])) taken++;
      end
    end
    if (pend.mode == MODE_MCAST ? taken != 0 : (asked != 0 && taken == asked)) return ST_OVC_HELD;
    return ST_ALLOC;
  endfunction

  // Matcher waits are settled one cycle late, when the registered slot of
  // the output shows whether another input took it
  vc_state_e state_q        [NUM_PORTS][NUM_VCS];
  int        branch_q       [NUM_PORTS][NUM_VCS];
  int        words_q        [NUM_PORTS][NUM_VCS];
  int        over_q         [NUM_PORTS][NUM_VCS];
  bit        at_limit_q     [NUM_PORTS][NUM_VCS];
  bit        starved_q      [NUM_PORTS][NUM_VCS];
  bit        blocked_q      [NUM_PORTS];
  bit        lost_q         [NUM_PORTS];
  bit        read_q         [NUM_PORTS];
  bit        pool_free_q    [NUM_PORTS];
  bit        valid_q;

  function automatic vc_state_e first_state(int p, int v, output int branch);
    conn_t      conn;
    win_entry_t win;
    conn   = snap_conn[p][v];
    win    = snap_win0[p][v];
    branch = -1;
    if (snap_read[p].valid && snap_read[p].vc == VC_W'(v)) return ST_SENT;
    if (win.valid && conn.valid) begin
      if (snap_read[p].valid) return ST_INPUT_BUSY;
      for (int q = 0; q < NUM_PORTS; q++) begin
        if (conn.branches[q]) begin
          if (q != 0 && !codec_given[q][conn.out_vc[q]]) return ST_NO_CREDIT;
          if (branch < 0) branch = q;
        end
      end
      return ST_MATCHER;
    end
    if (win.valid) return waiting_state(p, v);
    if (conn.valid) return tap_words[p][v] != '0 ? ST_WINDOW_EMPTY : ST_CONN_EMPTY;
    return ST_NO_WORD;
  endfunction

  function automatic vc_state_e settle(int p, int v);
    int         q;
    out_grant_t slot;
    q = branch_q[p][v];
    if (state_q[p][v] != ST_MATCHER || q < 0) return state_q[p][v];
    slot = snap_slot[q];
    if (slot.valid && slot.kind != SLOT_IDLE &&
        !(slot.in_port == PORT_W'(p) && slot.in_vc == VC_W'(v)))
      return ST_OUTPUT_BUSY;
    return ST_MATCHER;
  endfunction

  // ==========================================================================
  // Per-cycle count
  // ==========================================================================
  always @(posedge clk) if (enabled) begin
    if (snap_reset) begin
      valid_q = 1'b0;
    end else begin
      if (valid_q && counting) begin
        for (int p = 1; p < NUM_PORTS; p++) begin
          vc_state_e state[NUM_VCS];
          bit        any_words;
          bit        any_ready;
          int        at_share;
          any_words = 1'b0;
          at_share  = 0;
          for (int v = 0; v < NUM_VCS; v++) begin
            state[v] = settle(p, v);
            if (state[v] == ST_SENT) vc_reads[p][v]++;
          end
          cycles[p]++;
          if (blocked_q[p]) begin
            blocked[p]++;
            if (lost_q[p]) lost[p]++;
            if (!pool_free_q[p]) pool_out[p]++;
            for (int v = 0; v < NUM_VCS; v++) begin
              blocked_vcs[p][state[v]]++;
              blocked_words[p][state[v]] += longint'(words_q[p][v]);
              blocked_pool[p][state[v]]  += longint'(over_q[p][v]);
              if (at_limit_q[p][v]) at_share++;
            end
            share_vcs[p] += at_share;
          end
          for (int v = 0; v < NUM_VCS; v++) begin
            if (starved_q[p][v]) vc_starved[p][v]++;
            if (words_q[p][v] != 0) any_words = 1'b1;
          end
          if (read_q[p]) begin
            reads[p]++;
          end else if (any_words) begin
            read_idle[p]++;
            any_ready = 1'b0;
            foreach (IDLE_ORDER[k]) begin
              for (int v = 0; v < NUM_VCS; v++) begin
                if (!any_ready && state[v] == IDLE_ORDER[k]) begin
                  idle_cause[p][IDLE_ORDER[k]]++;
                  any_ready = 1'b1;
                end
              end
            end
          end
        end
      end

      // This cycle's states, to be settled at the next edge
      find_owners();
      for (int p = 0; p < NUM_PORTS; p++) begin
        bit ready;
        bit waiting;
        ready   = 1'b0;
        waiting = 1'b0;
        for (int v = 0; v < NUM_VCS; v++) begin
          int branch;
          state_q[p][v]    = first_state(p, v, branch);
          branch_q[p][v]   = branch;
          words_q[p][v]    = int'(tap_words[p][v]);
          over_q[p][v]     = int'(tap_over[p][v]);
          at_limit_q[p][v] = tap_held[p][v] >= tap_share[p];
          starved_q[p][v]  = p != 0 && codec_packet[p][v] && !codec_credit[p][v];
          if (p != 0 && codec_packet[p][v] && codec_credit[p][v]) ready = 1'b1;
          if (p != 0 && codec_packet[p][v]) waiting = 1'b1;
        end
        blocked_q[p]       = waiting && !snap_sent[p] && !ready;
        lost_q[p]          = p != 0 && blocked_q[p] && codec_capped[p];
        read_q[p]          = snap_read[p].valid;
        pool_free_q[p] = tap_pool_free[p];
      end
      valid_q = 1'b1;
    end
  end

  // ==========================================================================
  // Report
  // ==========================================================================
  function automatic string percent(real part, real whole);
    return $sformatf("%0.1f %%", whole > 0.0 ? 100.0 * part / whole : 0.0);
  endfunction

  function automatic string state_list(longint count[NUM_STATES], real whole, bit mean);
    string text;
    text = "";
    for (int s = 0; s < NUM_STATES; s++) begin
      if (count[s] == 0) continue;
      if (text != "") text = {text, ", "};
      if (mean)
        text = {text, $sformatf("%s %0.2f", STATE_NAME[s], whole > 0.0 ? real'(count[s]) / whole : 0.0)};
      else
        text = {text, $sformatf("%s %s", STATE_NAME[s], percent(real'(count[s]), whole))};
    end
    return text == "" ? "none" : text;
  endfunction

  function automatic void report_one(string label, string who, longint n_cycles,
                                     longint n_blocked, longint n_lost, longint n_reads,
                                     longint n_idle, longint n_pool_out, longint n_share,
                                     longint vcs[NUM_STATES], longint words[NUM_STATES],
                                     longint pool[NUM_STATES], longint idle[NUM_STATES]);
    longint word_sum;
    longint pool_sum;
    word_sum = 0;
    pool_sum = 0;
    for (int s = 0; s < NUM_STATES; s++) begin
      word_sum += words[s];
      pool_sum += pool[s];
    end
    $display("BREAKDOWN %s %s: %0d cycles, codec blocked %s, allowance lost %s, read %s, read idle with words buffered %s",
             label, who, n_cycles, percent(real'(n_blocked), real'(n_cycles)),
             percent(real'(n_lost), real'(n_cycles)), percent(real'(n_reads), real'(n_cycles)),
             percent(real'(n_idle), real'(n_cycles)));
    if (n_blocked != 0) begin
      $display("BREAKDOWN %s %s blocked: pool exhausted in %s, %0.2f VCs at the share limit, %0.1f words buffered, %0.1f pool words held",
               label, who, percent(real'(n_pool_out), real'(n_blocked)),
               real'(n_share) / real'(n_blocked), real'(word_sum) / real'(n_blocked),
               real'(pool_sum) / real'(n_blocked));
      $display("BREAKDOWN %s %s blocked VCs: %s", label, who, state_list(vcs, real'(n_blocked), 1'b1));
      $display("BREAKDOWN %s %s blocked words: %s", label, who, state_list(words, real'(word_sum), 1'b0));
      $display("BREAKDOWN %s %s blocked pool: %s", label, who, state_list(pool, real'(pool_sum), 1'b0));
    end
    if (n_idle != 0)
      $display("BREAKDOWN %s %s read idle: %s", label, who, state_list(idle, real'(n_idle), 1'b0));
  endfunction

  // Ports first to last, one set of lines each when per_port is set, and
  // their sum. per_vc adds the codec VCs left with a packet and no credit.
  function automatic void report(string label, int first, int last, bit per_port, bit per_vc);
    longint sum_cycles, sum_blocked, sum_lost, sum_reads, sum_idle, sum_pool_out, sum_share;
    longint sum_vcs[NUM_STATES], sum_words[NUM_STATES], sum_pool[NUM_STATES], sum_cause[NUM_STATES];
    {sum_cycles, sum_blocked, sum_lost, sum_reads, sum_idle, sum_pool_out, sum_share} = '0;
    for (int s = 0; s < NUM_STATES; s++) begin
      sum_vcs[s]   = 0;
      sum_words[s] = 0;
      sum_pool[s]  = 0;
      sum_cause[s] = 0;
    end

    for (int p = first; p <= last; p++) begin
      if (per_port)
        report_one(label, $sformatf("input %0d", p), cycles[p], blocked[p], lost[p], reads[p],
                   read_idle[p], pool_out[p], share_vcs[p], blocked_vcs[p], blocked_words[p],
                   blocked_pool[p], idle_cause[p]);
      sum_cycles   += cycles[p];
      sum_blocked  += blocked[p];
      sum_lost     += lost[p];
      sum_reads    += reads[p];
      sum_idle     += read_idle[p];
      sum_pool_out += pool_out[p];
      sum_share    += share_vcs[p];
      for (int s = 0; s < NUM_STATES; s++) begin
        sum_vcs[s]   += blocked_vcs[p][s];
        sum_words[s] += blocked_words[p][s];
        sum_pool[s]  += blocked_pool[p][s];
        sum_cause[s] += idle_cause[p][s];
      end
    end
    report_one(label, $sformatf("inputs %0d to %0d", first, last), sum_cycles, sum_blocked,
               sum_lost, sum_reads, sum_idle, sum_pool_out, sum_share, sum_vcs, sum_words,
               sum_pool, sum_cause);

    if (per_vc) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        longint starved;
        longint read;
        starved = 0;
        read    = 0;
        for (int p = first; p <= last; p++) begin
          starved += vc_starved[p][v];
          read    += vc_reads[p][v];
        end
        $display("BREAKDOWN %s VC %0d: packet waiting without credit %s, read %s of input cycles",
                 label, v, percent(real'(starved), real'(sum_cycles)),
                 percent(real'(read), real'(sum_cycles)));
      end
    end
  endfunction

endmodule
