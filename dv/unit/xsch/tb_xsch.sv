// ============================================================================
// tb_xsch.sv : matcher unit test against buffer and allocator models
// ============================================================================

module tb_xsch;

  import grm_pkg::*;
  import grm_sched_pkg::*;

  localparam int NUM_OUT_VCS    = NUM_PORTS * NUM_VCS;
  localparam int MAX_WORDS      = 1 << 18;
  localparam int MAX_PACKETS    = 1 << 16;
  localparam int BACKLOG        = 24;
  localparam int STALL_CYCLES   = 5_000;
  localparam int DRAIN_CYCLES   = 20_000;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int QUIET_CYCLES   = 8;

  // Cycles before a launched read in which a cut of its input VC may still
  // cancel it, and the wider reach in which a cut of its VC or of another
  // VC on one of its output ports is only counted
  localparam int CUT_REACH = 2;
  localparam int LATE_CUT_REACH = 8;

  // Cycles after a cut in which a late done of the cut packet is accepted
  localparam int DONE_REACH = 4;

  // Cycles the source run may lag the model's view of the buffered words
  localparam int SRC_SETTLE = 4;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                                                 clk;
  // rst_n starts high, so that the first reset is a falling edge that the
  // asynchronous resets of the unit see
  logic                                                 rst_n = 1'b1;
  conn_t         [NUM_PORTS-1:0][  NUM_VCS-1:0]                conn_xsch_conn;
  conn_t         [NUM_PORTS-1:0][  NUM_VCS-1:0]                conn_xsch_next;
  win_entry_t    [NUM_PORTS-1:0][  NUM_VCS-1:0][WIN_DEPTH-1:0] ibuf_xsch_win;
  logic          [NUM_PORTS-1:0][  NUM_VCS-1:0]                ibuf_xsch_more;
  logic          [NUM_PORTS-1:0][NUM_BANKS-1:0]                ibuf_xsch_bank_veto;
  logic          [NUM_PORTS-1:0][  NUM_VCS-1:0]                codec_xsch_credit;
  logic          [NUM_PORTS-1:0][  NUM_VCS-1:0]                txp_xsch_credit_return;
  logic          [NUM_PORTS-1:0]                               port_up;
  sink_close_t   [NUM_PORTS-1:0]                               tmo_xsch_close;
  src_abort_t    [NUM_PORTS-1:0]                               tmo_xsch_abort;
  rd_launch_t    [NUM_PORTS-1:0]                               xsch_ibuf_rd_s6;
  rd_commit_t    [NUM_PORTS-1:0]                               xsch_ibuf_commit_s7;
  release_t      [NUM_PORTS-1:0]                               xsch_conn_release_s7;
  conn_done_t    [NUM_PORTS-1:0]                               xsch_conn_done_s7;
  logic          [NUM_PORTS-1:0][  NUM_VCS-1:0]                xsch_conn_eep_full;
  out_grant_t    [NUM_PORTS-1:0]                               xsch_xbar_grant_s7;
  logic          [NUM_PORTS-1:0][  NUM_VCS-1:0]                xsch_tmo_src_run;
  logic          [NUM_PORTS-1:0][  NUM_VCS-1:0]                xsch_tmo_sink_run;
  logic          [NUM_PORTS-1:0][  NUM_VCS-1:0]                xsch_tmo_sink_second;

  grm_xsch u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .conn_xsch_conn        (conn_xsch_conn),
      .conn_xsch_next        (conn_xsch_next),
      .ibuf_xsch_win         (ibuf_xsch_win),
      .ibuf_xsch_more        (ibuf_xsch_more),
      .ibuf_xsch_bank_veto   (ibuf_xsch_bank_veto),
      .codec_xsch_credit     (codec_xsch_credit),
      .txp_xsch_credit_return(txp_xsch_credit_return),
      .port_up               (port_up),
      .tmo_xsch_close        (tmo_xsch_close),
      .tmo_xsch_abort        (tmo_xsch_abort),
      .xsch_ibuf_rd_s6       (xsch_ibuf_rd_s6),
      .xsch_ibuf_commit_s7   (xsch_ibuf_commit_s7),
      .xsch_conn_release_s7  (xsch_conn_release_s7),
      .xsch_conn_done_s7     (xsch_conn_done_s7),
      .xsch_conn_eep_full    (xsch_conn_eep_full),
      .xsch_xbar_grant_s7    (xsch_xbar_grant_s7),
      .xsch_tmo_src_run      (xsch_tmo_src_run),
      .xsch_tmo_sink_run     (xsch_tmo_sink_run),
      .xsch_tmo_sink_second  (xsch_tmo_sink_second)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // The models are flops of their units: the values chosen at the end of a
  // cycle are taken at the next rising edge
  conn_t         [NUM_PORTS-1:0][  NUM_VCS-1:0]                conn_d;
  conn_t         [NUM_PORTS-1:0][  NUM_VCS-1:0]                next_d;
  win_entry_t    [NUM_PORTS-1:0][  NUM_VCS-1:0][WIN_DEPTH-1:0] win_d;
  logic          [NUM_PORTS-1:0][  NUM_VCS-1:0]                more_d;
  logic          [NUM_PORTS-1:0][NUM_BANKS-1:0]                veto_d;
  logic          [NUM_PORTS-1:0][  NUM_VCS-1:0]                credit_d;
  logic          [NUM_PORTS-1:0][  NUM_VCS-1:0]                return_d;
  logic          [NUM_PORTS-1:0]                               port_up_d;
  sink_close_t   [NUM_PORTS-1:0]                               close_d;
  src_abort_t    [NUM_PORTS-1:0]                               abort_d;

  always @(posedge clk) begin
    conn_xsch_conn         <= conn_d;
    conn_xsch_next         <= next_d;
    ibuf_xsch_win          <= win_d;
    ibuf_xsch_more         <= more_d;
    ibuf_xsch_bank_veto    <= veto_d;
    codec_xsch_credit      <= credit_d;
    txp_xsch_credit_return <= return_d;
    port_up                <= port_up_d;
    tmo_xsch_close         <= close_d;
    tmo_xsch_abort         <= abort_d;
  end

  // ==========================================================================
  // Model state
  // ==========================================================================
  typedef struct {
    int                   packet;
    int                   index;
    int                   addr;
    bit                   head;
    bit                   tail;
    bit                   tail_past0;
    logic [7:0]           addr_byte;
    logic [NUM_PORTS-1:0] delivered;
    bit                   committed;
    longint               commit_cycle;
    longint               window_cycle;
    longint               buffer_cycle;
  } word_rec_t;

  typedef struct {
    int                             port;
    int                             vc;
    int                             length;
    int                             first;
    int                             arrived;
    bit                             mcast;
    logic [NUM_PORTS-1:0]           route;
    logic [NUM_PORTS-1:0][VC_W-1:0] out_vc;
    logic [NUM_PORTS-1:0]           del;
    logic [NUM_PORTS-1:0]           branches;
    logic [NUM_PORTS-1:0]           released;
    logic [NUM_PORTS-1:0]           cut;
    bit                             granted;
    bit                             spill;
    longint                         spill_cycle;
    bit                             discard;
    bit                             aborted;
    bit                             finished;
    longint                         conn_cycle;
  } packet_rec_t;

  word_rec_t   words         [MAX_WORDS];
  packet_rec_t packets       [MAX_PACKETS];
  int          sent          [MAX_PACKETS][NUM_PORTS];
  int          num_words;
  int          num_packets;

  // Input VCs: packets not yet arrived, packets whose head has arrived and
  // that have not finished, buffered words and the two connections
  int          future_q      [NUM_PORTS][NUM_VCS][$];
  int          live_q        [NUM_PORTS][NUM_VCS][$];
  int          buffer_q      [NUM_PORTS][NUM_VCS][$];
  int          arriving      [NUM_PORTS][NUM_VCS];
  int          current       [NUM_PORTS][NUM_VCS];
  int          upcoming      [NUM_PORTS][NUM_VCS];
  longint      last_cut      [NUM_PORTS][NUM_VCS];
  longint      last_port_cut [NUM_PORTS];
  longint      done_at       [NUM_PORTS][NUM_VCS];
  longint      spill_done    [NUM_PORTS][NUM_VCS];
  int          free_addr     [NUM_PORTS][$];

  // Output VCs: owner (port times NUM_VCS plus VC, or -1), credits and the
  // stream seen by the output
  int          owner         [NUM_PORTS][NUM_VCS];
  longint      free_since    [NUM_PORTS][NUM_VCS];
  int          credits       [NUM_PORTS][NUM_VCS];
  int          returnable    [NUM_PORTS][NUM_VCS];
  bit          stream_open   [NUM_PORTS][NUM_VCS];
  int          stream_source [NUM_PORTS][NUM_VCS];
  int          second_owed   [NUM_PORTS][NUM_VCS];
  int          eep_owed      [NUM_PORTS][NUM_VCS];

  // Read launches and commits of the last cycles, by cycle modulo four
  rd_launch_t  read_hist     [4][NUM_PORTS];
  rd_commit_t  commit_hist   [4][NUM_PORTS];
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] veto_prev;
  int          commit_check  [NUM_PORTS];
  int          grant_vc      [NUM_PORTS];

  // Grants of early requests committed in the last cycle, seen as slots in
  // this one, the last word slot of each output port, and port losses
  // scheduled for the commit of an early grant
  bit          early_slot    [NUM_PORTS];
  int          last_slot_word[NUM_PORTS];
  longint      last_slot_at  [NUM_PORTS];
  bit          down_next     [NUM_PORTS];
  int          strike_vc     [NUM_PORTS];

  // Timers, codecs and stimulus episodes
  int          sink_count    [NUM_PORTS][NUM_VCS];
  bit          sink_pending  [NUM_PORTS][NUM_VCS];
  int          src_count     [NUM_PORTS][NUM_VCS];
  bit          src_pending   [NUM_PORTS][NUM_VCS];
  int          src_stall     [NUM_PORTS][NUM_VCS];
  int          src_stall_packet[NUM_PORTS][NUM_VCS];
  int          cap           [NUM_PORTS][NUM_VCS];
  int          starve_left   [NUM_PORTS][NUM_VCS];
  bit          hold          [NUM_PORTS][NUM_VCS];
  int          pause_left    [NUM_PORTS][NUM_VCS];
  int          veto_left     [NUM_PORTS][NUM_BANKS];
  int          down_left     [NUM_PORTS];
  bit          port_was_up   [NUM_PORTS];

  // Ends of output VC uses and of owed second words. The flags of the last
  // cycle are set there by closes, aborts and port losses, and the tails
  // and second words that the matcher committed in the last cycle are seen
  // in this one. A close landing after such an end is void.
  bit          owner_ended   [NUM_PORTS][NUM_VCS];
  bit          second_ended  [NUM_PORTS][NUM_VCS];
  bit          tail_seen     [NUM_PORTS][NUM_VCS];
  bit          paid_seen     [NUM_PORTS][NUM_VCS];
  bit          sink_run_prev [NUM_PORTS][NUM_VCS];

  // Directed closes, aborts and one-cycle port losses for the next edge,
  // stimulus timed on the matcher's payment of a second word or commit of a
  // tail, and the sink run of one output VC by cycle
  sink_close_t inject_close  [NUM_PORTS];
  src_abort_t  inject_abort  [NUM_PORTS];
  bit          inject_down   [NUM_PORTS];
  int          aim_paid;
  int          aim_tail_port;
  int          aim_tail_vc;
  int          aim_abort_port;
  int          aim_abort_vc;
  int          watch_port;
  int          watch_vc;
  bit          run_log       [longint];

  longint      cycle;

  // Loop bounds held in variables, so the simulator keeps the model's loops
  // as loops instead of copying their bodies
  int          port_count;
  int          vc_count;
  bit          model_on;
  longint      trace_from;
  longint      trace_to;
  int          quiet_count;
  longint      last_progress;
  int          alloc_turn;

  // ==========================================================================
  // Knobs of the running phase
  // ==========================================================================
  string       phase_name;
  int          in_lo;
  int          in_hi;
  int          out_lo;
  int          out_hi;
  int          vcs_used;
  int          out_vcs_used;
  int          len_min;
  int          len_max;
  int          mcast_pct;
  int          del_pct;
  int          arrive_pct;
  int          pause_odds;
  int          credit_pct;
  int          cap_min;
  int          cap_max;
  int          starve_odds;
  int          return_pct;
  int          veto_odds;
  int          drop_odds;
  int          alloc_pct;
  int          sink_limit;
  int          src_limit;
  bit          fixed_map;
  bit          disturb;
  int          strike_pct;
  bit          late_fill;

  // ==========================================================================
  // Counts
  // ==========================================================================
  int          count_grants;
  int          count_words;
  int          count_seconds;
  int          count_eeps;
  int          count_del_heads;
  int          count_partial;
  int          count_pop_only;
  int          count_cancelled;
  int          count_port_cancel;
  int          count_stray_cancel;
  int          count_closes;
  int          count_aborts;
  int          count_drops;
  int          count_spilled;
  int          count_vetoed;
  int          count_returns;
  int          count_late_done;
  int          count_second_drop;
  int          count_close_free;
  int          count_straight;
  int          count_del_tail     [3];
  int          count_early;
  int          count_early_next;
  int          count_early_cancel;
  int          count_strikes      [7];
  int          count_strike_meets;
  int          count_late_pairs;
  int          count_done_aborts;
  int          count_late_words;
  int          count_src_stalls;
  int          count_src_late;
  int          count_void_owner;
  int          count_void_second;
  int          count_run_drops;
  int          slots_used         [NUM_PORTS];
  int          eep_slots          [NUM_PORTS][NUM_VCS];
  int          second_slots       [NUM_PORTS][NUM_VCS];

  // First and last events per port since the marks were cleared
  longint      first_read         [NUM_PORTS];
  longint      first_commit       [NUM_PORTS];
  longint      first_grant        [NUM_PORTS];
  longint      last_grant         [NUM_PORTS];

  function automatic void clear_marks();
    for (int port = 0; port < port_count; port++) begin
      first_read[port]   = -1;
      first_commit[port] = -1;
      first_grant[port]  = -1;
      last_grant[port]   = -1;
    end
  endfunction

  task automatic fail(input string message);
    $display("ERROR cycle %0d phase %s: %s", cycle, phase_name, message);
    $fatal(1, "cycle %0d: %s", cycle, message);
  endtask

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic bit odds(input int one_in);
    return one_in > 0 && $urandom_range(one_in - 1) == 0;
  endfunction

  function automatic logic [NUM_PORTS-1:0] live_branches(input int packet);
    return packets[packet].branches & ~packets[packet].cut & ~packets[packet].released;
  endfunction

  function automatic int vc_id(input int port, input int vc);
    return port * NUM_VCS + vc;
  endfunction

  // ==========================================================================
  // Packets
  // ==========================================================================
  // past0 of -1 draws the end-marker position at random
  function automatic int new_packet(input int port, input int vc, input int length,
                                    input logic [NUM_PORTS-1:0] route,
                                    input logic [NUM_PORTS-1:0][VC_W-1:0] out_vc,
                                    input logic [NUM_PORTS-1:0] del, input int past0);
    int id;
    id = num_packets++;
    if (num_packets >= MAX_PACKETS || num_words + length >= MAX_WORDS) begin
      $fatal(1, "packet store full");
    end
    packets[id] = '{port: port, vc: vc, length: length, first: num_words, arrived: 0,
                    mcast: $countones(route) > 1, route: route, out_vc: out_vc, del: del,
                    branches: '0, released: '0, cut: '0, granted: 1'b0, spill: 1'b0,
                    spill_cycle: 0, discard: 1'b0, aborted: 1'b0, finished: 1'b0,
                    conn_cycle: -1};
    for (int j = 0; j < port_count; j++) sent[id][j] = 0;
    for (int k = 0; k < length; k++) begin
      word_rec_t word;
      word.packet       = id;
      word.index        = k;
      word.addr         = -1;
      word.head         = k == 0;
      word.tail         = k == length - 1;
      word.tail_past0   = word.tail && (word.head || (past0 < 0 ? chance(60) : past0 != 0));
      word.addr_byte    = 8'($urandom_range(255));
      word.delivered    = '0;
      word.committed    = 1'b0;
      word.commit_cycle = -1;
      word.window_cycle = -1;
      word.buffer_cycle = -1;
      words[num_words++] = word;
    end
    future_q[port][vc].push_back(id);
    return id;
  endfunction

  function automatic void random_packet(input int port, input int vc);
    logic [NUM_PORTS-1:0]           route;
    logic [NUM_PORTS-1:0][VC_W-1:0] out_vc;
    logic [NUM_PORTS-1:0]           del;
    int                             fanout;
    route  = '0;
    out_vc = '0;
    del    = '0;
    fanout = chance(mcast_pct) ? $urandom_range(4, 2) : 1;
    if (fanout > out_hi - out_lo + 1) fanout = out_hi - out_lo + 1;
    if (fixed_map) begin
      route[out_lo + (port - in_lo + vc) % (out_hi - out_lo + 1)] = 1'b1;
    end else begin
      while ($countones(route) < fanout) route[$urandom_range(out_hi, out_lo)] = 1'b1;
    end
    for (int j = 0; j < port_count; j++) begin
      if (route[j]) begin
        out_vc[j] = fixed_map ? VC_W'(vc) : VC_W'($urandom_range(out_vcs_used - 1));
        del[j]    = chance(del_pct);
      end
    end
    void'(new_packet(port, vc, $urandom_range(len_max, len_min), route, out_vc, del, -1));
  endfunction

  // ==========================================================================
  // Output checks
  // ==========================================================================
  task automatic check_read(input int port);
    rd_launch_t read;
    bit         found;
    read = xsch_ibuf_rd_s6[port];
    read_hist[cycle%4][port] = read;
    if ($isunknown(read.valid)) fail($sformatf("read launch of port %0d unknown", port));
    if (!read.valid) return;
    if (first_read[port] < 0) first_read[port] = cycle;
    found = 1'b0;
    for (int k = 0; k < WIN_DEPTH; k++) begin
      if (ibuf_xsch_win[port][read.vc][k].valid &&
          ibuf_xsch_win[port][read.vc][k].desc.addr == read.addr) begin
        found = 1'b1;
      end
    end
    if (!found) begin
      fail($sformatf("read of port %0d VC %0d address %0d is not in the window", port, read.vc,
                     read.addr));
    end
    if (veto_prev[port][read.addr[0]] && ibuf_xsch_bank_veto[port][read.addr[0]]) begin
      fail($sformatf("read of port %0d address %0d launched in vetoed bank %0d", port,
                     read.addr, read.addr[0]));
    end
    if (ibuf_xsch_bank_veto[port] != '0) count_vetoed++;
  endtask

  task automatic take_credit(input int port, input int vc, input int charge, input string what);
    credits[port][vc] -= charge;
    returnable[port][vc] += charge;
    if (credits[port][vc] < 0) begin
      fail($sformatf("%s on output VC (%0d,%0d) without a credit", what, port, vc));
    end
  endtask

  task automatic grant_word(input int port, input out_grant_t grant);
    int         in_port;
    int         in_vc;
    int         packet;
    int         index;
    int         id;
    int         source;
    int         out_vc;
    rd_launch_t read;
    in_port = int'(grant.in_port);
    in_vc   = int'(grant.in_vc);
    out_vc  = int'(grant.out_vc);
    if (in_port >= NUM_PORTS) fail($sformatf("grant on port %0d from port %0d", port, in_port));
    source = vc_id(in_port, in_vc);
    if (live_q[in_port][in_vc].size() == 0) begin
      fail($sformatf("grant on port %0d for input VC (%0d,%0d), which holds no packet", port,
                     in_port, in_vc));
    end
    packet = live_q[in_port][in_vc][0];
    if (current[in_port][in_vc] != packet) begin
      fail($sformatf("grant on port %0d for input VC (%0d,%0d) without a connection", port,
                     in_port, in_vc));
    end
    if (!live_branches(packet)[port]) begin
      fail($sformatf("grant on port %0d for input VC (%0d,%0d), not a live branch (cut %b)",
                     port, in_port, in_vc, packets[packet].cut[port]));
    end
    if (int'(packets[packet].out_vc[port]) != out_vc) begin
      fail($sformatf("grant on port %0d for input VC (%0d,%0d) names output VC %0d, not %0d",
                     port, in_port, in_vc, out_vc, packets[packet].out_vc[port]));
    end
    index = sent[packet][port];
    if (index >= packets[packet].arrived) begin
      fail($sformatf("grant on port %0d of word %0d of input VC (%0d,%0d), never buffered", port,
                     index, in_port, in_vc));
    end
    id = packets[packet].first + index;
    if (words[id].committed && words[id].commit_cycle < cycle - 1) begin
      fail($sformatf("grant on port %0d of word %0d of input VC (%0d,%0d), committed in %0d",
                     port, index, in_port, in_vc, words[id].commit_cycle));
    end
    if (grant.head != words[id].head || grant.tail != words[id].tail ||
        grant.tail_past0 != words[id].tail_past0 || grant.del != packets[packet].del[port]) begin
      fail($sformatf("grant on port %0d of word %0d of input VC (%0d,%0d): %p, expected %b%b%b%b",
                     port, index, in_port, in_vc, grant, words[id].head, words[id].tail,
                     words[id].tail_past0, packets[packet].del[port]));
    end

    // Its read two cycles before
    read = read_hist[(cycle+2)%4][in_port];
    if (!read.valid || int'(read.vc) != in_vc || int'(read.addr) != words[id].addr) begin
      fail($sformatf("grant on port %0d of input VC (%0d,%0d) word %0d at %0d: read was %p",
                     port, in_port, in_vc, index, words[id].addr, read));
    end
    if (grant_vc[in_port] >= 0 && grant_vc[in_port] != in_vc) begin
      fail($sformatf("input port %0d granted VCs %0d and %0d in one slot", in_port,
                     grant_vc[in_port], in_vc));
    end
    grant_vc[in_port] = in_vc;

    // Output stream
    if (grant.head) begin
      if (stream_open[port][out_vc] || second_owed[port][out_vc] > 0 ||
          eep_owed[port][out_vc] > 0) begin
        fail($sformatf("head on output VC (%0d,%0d) from (%0d,%0d): open %0d second %0d eep %0d",
                       port, out_vc, in_port, in_vc, stream_open[port][out_vc],
                       second_owed[port][out_vc], eep_owed[port][out_vc]));
      end
      stream_open[port][out_vc]   = 1'b1;
      stream_source[port][out_vc] = source;
    end else if (!stream_open[port][out_vc] || stream_source[port][out_vc] != source) begin
      fail($sformatf("word %0d of (%0d,%0d) on output VC (%0d,%0d) interleaves another packet",
                     index, in_port, in_vc, port, out_vc));
    end
    if (grant.tail) begin
      stream_open[port][out_vc] = 1'b0;
      if (word_second(grant.head, grant.tail, grant.tail_past0, grant.del)) begin
        second_owed[port][out_vc]++;
      end
    end

    take_credit(port, out_vc, int'(word_charge(grant.head, grant.tail, grant.tail_past0,
                                               grant.del)), "word");
    if (grant.del && grant.head && !grant.tail) count_del_heads++;
    if (grant.del && grant.tail) begin
      count_del_tail[grant.head ? 0 : (grant.tail_past0 ? 1 : 2)]++;
    end
    if (early_slot[in_port]) check_early(port, packet, index, id);
    last_slot_word[port] = id;
    last_slot_at[port]   = cycle;

    if (words[id].delivered != '0) count_partial++;
    if (words[id].delivered != '0 && xsch_tmo_src_run[in_port][in_vc]) count_src_late++;
    words[id].delivered[port] = 1'b1;
    sent[packet][port]++;
    count_words++;
  endtask

  // An early grant takes a body word of a unicast packet. Either it follows
  // the grant of the word before it in the slot before, or the word after
  // it was a body word in the window when the request was made, three
  // cycles before the slot.
  task automatic check_early(input int port, input int packet, input int index, input int id);
    bit leads;
    bit follows;
    count_early++;
    if (packets[packet].mcast || $countones(packets[packet].branches) != 1 ||
        words[id].head || words[id].tail) begin
      fail($sformatf("early grant on port %0d of word %0d of (%0d,%0d): head %0d tail %0d mcast %0d",
                     port, index, packets[packet].port, packets[packet].vc, words[id].head,
                     words[id].tail, packets[packet].mcast));
    end
    follows = last_slot_at[port] == cycle - 1 && last_slot_word[port] == id - 1 && index >= 2;
    leads  = index + 1 < packets[packet].length && !words[id+1].tail &&
             words[id+1].window_cycle >= 0 && words[id+1].window_cycle <= cycle - 3;
    if (follows) count_early_next++;
    if (!follows && !leads) begin
      fail($sformatf("early grant on port %0d of word %0d of (%0d,%0d) with no body word beside it",
                     port, index, packets[packet].port, packets[packet].vc));
    end
  endtask

  task automatic check_grants();
    for (int port = 0; port < port_count; port++) grant_vc[port] = -1;
    for (int port = 0; port < port_count; port++) begin
      out_grant_t grant;
      int         out_vc;
      grant = xsch_xbar_grant_s7[port];
      if ($isunknown(grant.valid)) fail($sformatf("grant of port %0d unknown", port));
      if (!grant.valid) continue;
      if ($isunknown(grant)) fail($sformatf("grant of port %0d has unknown fields", port));
      out_vc = int'(grant.out_vc);
      count_grants++;
      slots_used[port]++;
      if (first_grant[port] < 0) first_grant[port] = cycle;
      last_grant[port] = cycle;
      last_progress = cycle;
      unique case (grant.kind)
        SLOT_WORD: grant_word(port, grant);
        SLOT_SECOND: begin
          if (second_owed[port][out_vc] == 0) begin
            fail($sformatf("second word on output VC (%0d,%0d), none owed", port, out_vc));
          end
          second_owed[port][out_vc]--;
          paid_seen[port][out_vc] = 1'b1;
          take_credit(port, out_vc, 1, "second word");
          count_seconds++;
          second_slots[port][out_vc]++;
        end
        SLOT_EEP: begin
          if (eep_owed[port][out_vc] == 0) begin
            fail($sformatf("EEP on output VC (%0d,%0d), none owed", port, out_vc));
          end
          if (second_owed[port][out_vc] > 0) begin
            fail($sformatf("EEP on output VC (%0d,%0d) ahead of a second word", port, out_vc));
          end
          eep_owed[port][out_vc]--;
          stream_open[port][out_vc] = 1'b0;
          take_credit(port, out_vc, 1, "EEP");
          count_eeps++;
          eep_slots[port][out_vc]++;
        end
        default: fail($sformatf("grant of port %0d with idle kind", port));
      endcase
    end
  endtask

  // A cancelled grant of an older word also cancels the grants after it,
  // so the output ports of every word up to the read one are looked at
  function automatic bit port_cut_near(input int port, input int vc, input int addr);
    if (last_cut[port][vc] >= cycle - 2 - LATE_CUT_REACH) return 1'b1;
    foreach (buffer_q[port][vc][k]) begin
      int packet;
      packet = words[buffer_q[port][vc][k]].packet;
      for (int j = 0; j < port_count; j++) begin
        if (packets[packet].route[j] && last_port_cut[j] >= cycle - 2 - CUT_REACH) return 1'b1;
      end
      if (words[buffer_q[port][vc][k]].addr == addr) return 1'b0;
    end
    return 1'b0;
  endfunction

  // A launched read ends in a grant, a commit or a cancellation by a cut
  task automatic check_read_outcomes();
    for (int port = 0; port < port_count; port++) begin
      rd_launch_t read;
      rd_commit_t commit;
      read   = read_hist[(cycle+2)%4][port];
      commit = commit_hist[(cycle+3)%4][port];
      if (cycle < 2 || !read.valid || grant_vc[port] >= 0) continue;
      // A cut of another VC on one of the word's output ports, or a cut of
      // its own VC some cycles before, also cancels reads. It costs slots
      // and no data, so it is counted and reported.
      if (last_cut[port][read.vc] < cycle - 2 - CUT_REACH) begin
        if (port_cut_near(port, int'(read.vc), int'(read.addr))) begin
          count_port_cancel++;
          continue;
        end
        if (count_stray_cancel < 10) begin
          $display("ERROR cycle %0d: read of port %0d VC %0d in cycle %0d has no grant and met no cut",
                   cycle, port, read.vc, cycle - 2);
        end
        count_stray_cancel++;
        continue;
      end
      if (!(commit.valid && commit.vc == read.vc)) count_cancelled++;
    end
  endtask

  // A committed word has reached every branch that was not cut before the
  // commit. Its grants are seen one cycle after the commit.
  task automatic check_commits();
    for (int port = 0; port < port_count; port++) begin
      int                   id;
      int                   packet;
      logic [NUM_PORTS-1:0] need;
      id = commit_check[port];
      commit_check[port] = -1;
      if (id < 0) continue;
      packet = words[id].packet;
      if (packets[packet].aborted || packets[packet].spill) continue;
      need = packets[packet].branches & ~packets[packet].cut;
      if ((words[id].delivered & need) != need) begin
        fail($sformatf("word %0d of input VC (%0d,%0d) committed after branches %b of %b",
                       words[id].index, packets[packet].port, packets[packet].vc,
                       words[id].delivered, need));
      end
    end
  endtask

  // ==========================================================================
  // Allocator model
  // ==========================================================================
  function automatic bit holds(input int packet, input int port, input int out_vc);
    return packet >= 0 && live_branches(packet)[port] &&
        int'(packets[packet].out_vc[port]) == out_vc;
  endfunction

  function automatic void free_out_vc(input int port, input int out_vc, input int in_port,
                                      input int in_vc, input int keeper);
    if (holds(keeper, port, out_vc)) return;
    if (owner[port][out_vc] == vc_id(in_port, in_vc)) begin
      owner[port][out_vc]      = -1;
      free_since[port][out_vc] = cycle;
    end
  endfunction

  // A packet left without branches by a cut is spilled and its connection
  // dropped
  task automatic cut_branch(input int packet, input int port, input bit owes_eep);
    int in_port;
    int in_vc;
    int out_vc;
    int keeper;
    in_port = packets[packet].port;
    in_vc   = packets[packet].vc;
    out_vc  = int'(packets[packet].out_vc[port]);
    packets[packet].cut[port] = 1'b1;
    last_cut[in_port][in_vc] = cycle;
    last_port_cut[port]      = cycle;
    if (owes_eep) eep_owed[port][out_vc]++;
    keeper = current[in_port][in_vc] == packet ? upcoming[in_port][in_vc] :
        current[in_port][in_vc];
    free_out_vc(port, out_vc, in_port, in_vc, keeper);
    if (live_branches(packet) == '0 && !packets[packet].spill) begin
      if (current[in_port][in_vc] == packet) current[in_port][in_vc] = -1;
      if (upcoming[in_port][in_vc] == packet) upcoming[in_port][in_vc] = -1;
      packets[packet].spill       = 1'b1;
      packets[packet].spill_cycle = cycle;
    end
  endtask

  task automatic process_releases();
    for (int port = 0; port < port_count; port++) begin
      release_t   rel;
      out_grant_t grant;
      int         in_port;
      int         in_vc;
      int         packet;
      rel   = xsch_conn_release_s7[port];
      grant = xsch_xbar_grant_s7[port];
      if ($isunknown(rel.valid)) fail($sformatf("release of port %0d unknown", port));
      if (grant.valid && grant.kind == SLOT_WORD && grant.tail &&
          !(rel.valid && rel.out_vc == grant.out_vc)) begin
        fail($sformatf("tail granted on output VC (%0d,%0d) without its release", port,
                       grant.out_vc));
      end
      if (!rel.valid) continue;
      if (!(grant.valid && grant.kind == SLOT_WORD && grant.tail && grant.out_vc == rel.out_vc))
      begin
        fail($sformatf("release of output VC (%0d,%0d) without a tail grant", port, rel.out_vc));
      end
      in_port = int'(grant.in_port);
      in_vc   = int'(grant.in_vc);
      packet  = current[in_port][in_vc];
      tail_seen[port][int'(rel.out_vc)] = 1'b1;
      packets[packet].released[port] = 1'b1;
      free_out_vc(port, int'(rel.out_vc), in_port, in_vc, upcoming[in_port][in_vc]);
      if (holds(upcoming[in_port][in_vc], port, int'(rel.out_vc))) count_straight++;
    end
  endtask

  task automatic process_done();
    for (int port = 0; port < port_count; port++) begin
      conn_done_t done;
      int         vc;
      int         packet;
      int         tail;
      logic [NUM_PORTS-1:0] need;
      done = xsch_conn_done_s7[port];
      if ($isunknown(done.valid)) fail($sformatf("done of port %0d unknown", port));
      if (!done.valid) continue;
      vc     = int'(done.vc);
      packet = current[port][vc];
      if (packet < 0) begin
        if (cycle - last_cut[port][vc] <= DONE_REACH) begin
          count_late_done++;
          continue;
        end
        fail($sformatf("done of input VC (%0d,%0d) without a connection", port, vc));
      end
      tail = packets[packet].first + packets[packet].length - 1;
      need = packets[packet].branches & ~packets[packet].cut;
      if (packets[packet].arrived < packets[packet].length ||
          (words[tail].delivered & need) != need) begin
        fail($sformatf("done of input VC (%0d,%0d) before its tail reached branches %b", port,
                       vc, need));
      end
      if (live_branches(packet) != '0) begin
        fail($sformatf("done of input VC (%0d,%0d) with branches %b not released", port, vc,
                       live_branches(packet)));
      end
      if (buffer_q[port][vc].size() > 0 && words[buffer_q[port][vc][0]].packet == packet) begin
        fail($sformatf("done of input VC (%0d,%0d) with words of the packet still buffered",
                       port, vc));
      end
      if (live_q[port][vc][0] != packet) fail("done of a packet that is not the oldest");
      done_at[port][vc] = cycle;
      void'(live_q[port][vc].pop_front());
      packets[packet].finished = 1'b1;
      current[port][vc]  = upcoming[port][vc];
      upcoming[port][vc] = -1;
      last_progress      = cycle;
    end
  endtask

  task automatic process_commits();
    for (int port = 0; port < port_count; port++) begin
      rd_commit_t commit;
      rd_launch_t read;
      int         vc;
      int         id;
      commit = xsch_ibuf_commit_s7[port];
      commit_hist[cycle%4][port] = commit;
      if ($isunknown(commit.valid)) fail($sformatf("commit of port %0d unknown", port));
      if (!commit.valid) continue;
      if (first_commit[port] < 0) first_commit[port] = cycle;
      vc = int'(commit.vc);
      if (buffer_q[port][vc].size() == 0) begin
        fail($sformatf("commit of input VC (%0d,%0d) with an empty window", port, vc));
      end
      id = buffer_q[port][vc].pop_front();
      words[id].committed    = 1'b1;
      words[id].commit_cycle = cycle;
      free_addr[port].push_back(words[id].addr);
      commit_check[port] = id;
      read = read_hist[(cycle+3)%4][port];
      if (!(read.valid && int'(read.vc) == vc)) count_pop_only++;
      last_progress = cycle;
    end
  endtask

  // A packet that lost a branch and has none left, its other branches
  // released by tails that were not its last delivery, is spilled by the
  // allocator in the same way
  task automatic process_lost();
    for (int port = 0; port < port_count; port++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        int packet;
        packet = current[port][vc];
        if (packet < 0) continue;
        if (packets[packet].cut != '0 && live_branches(packet) == '0 &&
            !packets[packet].spill && !packets[packet].finished) begin
          current[port][vc]           = -1;
          packets[packet].spill       = 1'b1;
          packets[packet].spill_cycle = cycle;
          last_cut[port][vc]          = cycle;
        end
      end
    end
  endtask

  task automatic process_cuts();
    bit owner_void [NUM_PORTS][NUM_VCS];
    bit second_void[NUM_PORTS][NUM_VCS];

    // Ends of the matcher's last cycle. The owner's part of the sink run
    // formed in that cycle is dropped, so only an owed second word can hold
    // the run now.
    for (int port = 0; port < port_count; port++) begin
      for (int vc = 0; vc < vc_count; vc++) begin
        owner_void[port][vc]   = owner_ended[port][vc] || tail_seen[port][vc];
        second_void[port][vc]  = second_ended[port][vc] || paid_seen[port][vc];
        owner_ended[port][vc]  = 1'b0;
        second_ended[port][vc] = 1'b0;
        if (owner_void[port][vc] && xsch_tmo_sink_run[port][vc] &&
            !xsch_tmo_sink_second[port][vc]) begin
          fail($sformatf("sink run of output VC (%0d,%0d) holds in the cycle after its use ended",
                         port, vc));
        end
        if (owner_void[port][vc] && sink_run_prev[port][vc] && !xsch_tmo_sink_run[port][vc]) begin
          count_run_drops++;
        end
        sink_run_prev[port][vc] = xsch_tmo_sink_run[port][vc];
      end
    end

    // Sink-stall closes
    for (int port = 0; port < port_count; port++) begin
      int out_vc;
      int holder;
      if (!tmo_xsch_close[port].valid) continue;
      out_vc = int'(tmo_xsch_close[port].out_vc);
      holder = owner[port][out_vc];
      count_closes++;
      last_port_cut[port] = cycle;
      if (cycle >= trace_from && cycle <= trace_to) begin
        $display("%0d close of (%0d,%0d) owned by %0d", cycle, port, out_vc, holder);
      end

      // A close raised before what it would close ended, and landing in the
      // cycle after the end, owes nothing, drops nothing and ends nothing.
      // It still cuts the grants in flight on its port.
      if (tmo_xsch_close[port].second ? second_void[port][out_vc] : owner_void[port][out_vc]) begin
        if (tmo_xsch_close[port].second) count_void_second++;
        else count_void_owner++;
        continue;
      end

      // A close of an owed second word discards it, and the close's EEP ends
      // its packet. The output VC's owner keeps it, and its words follow the
      // EEP. An abort of that owner in the same cycle ends another packet,
      // which owes an EEP of its own below. A close of the owner's word never
      // meets an owed second word. A close owes its EEP whether or not the VC
      // has an owner.
      if (tmo_xsch_close[port].second) begin
        if (second_owed[port][out_vc] == 0) begin
          fail($sformatf("close of an owed second word on output VC (%0d,%0d), none owed", port,
                         out_vc));
        end
        second_owed[port][out_vc]  = 0;
        second_ended[port][out_vc] = 1'b1;
        eep_owed[port][out_vc]++;
        count_second_drop++;
        continue;
      end
      if (second_owed[port][out_vc] > 0) begin
        fail($sformatf("close of the owner's word on output VC (%0d,%0d) owing a second word",
                       port, out_vc));
      end
      owner_ended[port][out_vc] = 1'b1;
      if (holder < 0) begin
        eep_owed[port][out_vc]++;
        count_close_free++;
        continue;
      end
      if (holds(current[holder/NUM_VCS][holder%NUM_VCS], port, out_vc)) begin
        cut_branch(current[holder/NUM_VCS][holder%NUM_VCS], port, 1'b1);
      end else if (holds(upcoming[holder/NUM_VCS][holder%NUM_VCS], port, out_vc)) begin
        cut_branch(upcoming[holder/NUM_VCS][holder%NUM_VCS], port, 1'b1);
      end else begin
        fail($sformatf("output VC (%0d,%0d) owned by no connection of its owner", port, out_vc));
      end
    end

    // Source-stall aborts close every live branch with an EEP
    for (int port = 0; port < port_count; port++) begin
      int vc;
      int packet;
      if (!tmo_xsch_abort[port].valid) continue;
      vc     = int'(tmo_xsch_abort[port].vc);
      packet = current[port][vc];
      count_aborts++;
      last_cut[port][vc] = cycle;
      // The abort ends the use of every output VC on the connection the
      // matcher holds, which still names branches whose tails it committed
      // in the last cycle
      if (done_at[port][vc] != cycle && conn_xsch_conn[port][vc].valid) begin
        for (int j = 0; j < port_count; j++) begin
          if (conn_xsch_conn[port][vc].branches[j]) begin
            owner_ended[j][int'(conn_xsch_conn[port][vc].out_vc[j])] = 1'b1;
          end
        end
      end
      // The allocator takes the next packet up a cycle after the done, so
      // an abort in the cycle of the done finds the ended packet and cuts
      // nothing
      if (done_at[port][vc] == cycle) begin
        count_done_aborts++;
        continue;
      end
      if (packet < 0) continue;
      packets[packet].aborted = 1'b1;
      for (int j = 0; j < port_count; j++) begin
        if (live_branches(packet)[j]) cut_branch(packet, j, 1'b1);
      end
      if (!packets[packet].spill) begin
        current[port][vc]           = -1;
        packets[packet].spill       = 1'b1;
        packets[packet].spill_cycle = cycle;
      end
    end

    // Port loss cuts every branch to the port without an EEP
    for (int port = 0; port < port_count; port++) begin
      if (port_up[port]) begin
        port_was_up[port] = 1'b1;
        continue;
      end
      for (int vc = 0; vc < vc_count; vc++) begin
        owner_ended[port][vc]  = 1'b1;
        second_ended[port][vc] = 1'b1;
      end
      for (int vc = 0; vc < vc_count; vc++) credits[port][vc] = 0;
      if (!port_was_up[port]) continue;
      port_was_up[port] = 1'b0;
      count_drops++;
      last_port_cut[port] = cycle;
      for (int in_port = 0; in_port < port_count; in_port++) begin
        for (int vc = 0; vc < vc_count; vc++) begin
          if (current[in_port][vc] >= 0 && live_branches(current[in_port][vc])[port]) begin
            cut_branch(current[in_port][vc], port, 1'b0);
          end
          if (upcoming[in_port][vc] >= 0 && live_branches(upcoming[in_port][vc])[port]) begin
            cut_branch(upcoming[in_port][vc], port, 1'b0);
          end
        end
      end
      for (int vc = 0; vc < vc_count; vc++) begin
        owner[port][vc]         = -1;
        free_since[port][vc]    = cycle;
        stream_open[port][vc]   = 1'b0;
        second_owed[port][vc]   = 0;
        eep_owed[port][vc]      = 0;
        returnable[port][vc]    = 0;
      end
    end
  endtask

  // A spilled packet leaves the buffer in the cycle after its cut, and the
  // next connection follows two cycles later to let a late done pass
  task automatic process_spills();
    for (int port = 0; port < port_count; port++) begin
      for (int vc = 0; vc < vc_count; vc++) begin
        int packet;
        if (live_q[port][vc].size() == 0) continue;
        packet = live_q[port][vc][0];
        if (packets[packet].spill && cycle > packets[packet].spill_cycle &&
            current[port][vc] != packet) begin
          while (buffer_q[port][vc].size() > 0 &&
                 words[buffer_q[port][vc][0]].packet == packet) begin
            free_addr[port].push_back(words[buffer_q[port][vc][0]].addr);
            void'(buffer_q[port][vc].pop_front());
            count_spilled++;
          end
          foreach (buffer_q[port][vc][k]) begin
            if (words[buffer_q[port][vc][k]].packet == packet) fail("spilled words out of order");
          end
          packets[packet].discard  = 1'b1;
          packets[packet].finished = 1'b1;
          void'(live_q[port][vc].pop_front());
          if (upcoming[port][vc] == packet) upcoming[port][vc] = -1;
          spill_done[port][vc] = cycle;
          last_progress = cycle;
        end
        if (current[port][vc] < 0 && upcoming[port][vc] >= 0 &&
            live_q[port][vc].size() > 0 && live_q[port][vc][0] == upcoming[port][vc] &&
            cycle >= spill_done[port][vc] + 2) begin
          current[port][vc]  = upcoming[port][vc];
          upcoming[port][vc] = -1;
        end
      end
    end
  endtask

  function automatic bit out_vc_free(input int port, input int out_vc, input int in_port,
                                     input int in_vc);
    if (!port_up[port] || !port_up_d[port] || xsch_conn_eep_full[port][out_vc]) return 1'b0;
    if (owner[port][out_vc] == vc_id(in_port, in_vc)) return 1'b1;
    return owner[port][out_vc] < 0 && free_since[port][out_vc] < cycle;
  endfunction

  function automatic bit try_connect(input int packet, input bit as_next);
    logic [NUM_PORTS-1:0] route;
    int                   in_port;
    int                   in_vc;
    in_port = packets[packet].port;
    in_vc   = packets[packet].vc;
    route   = packets[packet].route & port_up & port_up_d;
    if (route == '0) begin
      if (!as_next) begin
        packets[packet].spill       = 1'b1;
        packets[packet].spill_cycle = cycle;
        last_cut[in_port][in_vc]    = cycle;
      end
      return 1'b0;
    end
    for (int j = 0; j < port_count; j++) begin
      if (route[j] && !out_vc_free(j, int'(packets[packet].out_vc[j]), in_port, in_vc)) begin
        return 1'b0;
      end
      // Only the current packet's own output VC passes straight
      if (route[j] && !as_next && owner[j][packets[packet].out_vc[j]] >= 0) return 1'b0;
    end
    for (int j = 0; j < port_count; j++) begin
      if (route[j]) owner[j][packets[packet].out_vc[j]] = vc_id(in_port, in_vc);
    end
    packets[packet].branches   = route;
    packets[packet].granted    = 1'b1;
    packets[packet].conn_cycle = cycle + 1;
    return 1'b1;
  endfunction

  task automatic allocate();
    alloc_turn = (alloc_turn + 1) % (NUM_PORTS * NUM_VCS);
    for (int n = 0; n < port_count * vc_count; n++) begin
      int port;
      int vc;
      int packet;
      port = ((alloc_turn + n) % NUM_OUT_VCS) / NUM_VCS;
      vc   = ((alloc_turn + n) % NUM_OUT_VCS) % NUM_VCS;
      if (live_q[port][vc].size() == 0) continue;
      packet = live_q[port][vc][0];
      if (current[port][vc] < 0 && upcoming[port][vc] < 0 && !packets[packet].granted &&
          !packets[packet].spill && cycle >= spill_done[port][vc] + 2 && chance(alloc_pct)) begin
        if (try_connect(packet, 1'b0)) current[port][vc] = packet;
      end
      if (current[port][vc] == packet && upcoming[port][vc] < 0 &&
          live_q[port][vc].size() > 1) begin
        packet = live_q[port][vc][1];
        if (!packets[packet].granted && !packets[packet].spill && chance(alloc_pct)) begin
          if (try_connect(packet, 1'b1)) upcoming[port][vc] = packet;
        end
      end
    end
  endtask

  // ==========================================================================
  // Buffer, codec, timer and link models
  // ==========================================================================
  task automatic arrive();
    for (int port = in_lo; port <= in_hi; port++) begin
      for (int vc = 0; vc < vc_count; vc++) begin
        int packet;
        int id;
        int pick;
        if (pause_left[port][vc] > 0) begin
          pause_left[port][vc]--;
          continue;
        end
        if (disturb && odds(pause_odds)) pause_left[port][vc] = $urandom_range(120, 20);
        if (!chance(arrive_pct)) continue;
        if (arriving[port][vc] < 0) begin
          if (future_q[port][vc].size() == 0) continue;
          arriving[port][vc] = future_q[port][vc].pop_front();
        end
        packet = arriving[port][vc];
        id     = packets[packet].first + packets[packet].arrived;
        if (packets[packet].discard) begin
          count_spilled++;
        end else begin
          if (buffer_q[port][vc].size() >= BACKLOG || free_addr[port].size() == 0) continue;
          pick = $urandom_range(free_addr[port].size() - 1);
          words[id].addr = free_addr[port][pick];
          free_addr[port].delete(pick);
          buffer_q[port][vc].push_back(id);
          words[id].buffer_cycle = cycle;
          if (words[id].head) live_q[port][vc].push_back(packet);
        end
        packets[packet].arrived++;
        if (packets[packet].arrived == packets[packet].length) arriving[port][vc] = -1;
        last_progress = cycle;
      end
    end
  endtask

  task automatic count_credits();
    for (int port = 0; port < port_count; port++) begin
      for (int vc = 0; vc < vc_count; vc++) begin
        if (codec_xsch_credit[port][vc]) credits[port][vc]++;
        if (txp_xsch_credit_return[port][vc]) credits[port][vc]++;
      end
    end
  endtask

  // Source run against the buffered words. The run must hold once the open
  // packet of the VC has had no buffered word that no branch has received
  // for SRC_SETTLE cycles, and must not hold while such a word has been
  // buffered that long. The cycles after a cut of the VC are left out.
  task automatic check_source_run();
    for (int port = 0; port < port_count; port++) begin
      for (int vc = 0; vc < vc_count; vc++) begin
        int packet;
        bit fresh;
        bit fresh_settled;
        bit stalled;
        packet        = current[port][vc];
        fresh         = 1'b0;
        fresh_settled = 1'b0;
        foreach (buffer_q[port][vc][k]) begin
          int id;
          id = buffer_q[port][vc][k];
          if (words[id].delivered == '0) begin
            fresh = 1'b1;
            if (words[id].buffer_cycle <= cycle - SRC_SETTLE) fresh_settled = 1'b1;
          end
        end
        stalled = packet >= 0 && !packets[packet].spill && !packets[packet].finished &&
                  words[packets[packet].first].delivered != '0 && !fresh &&
                  last_cut[port][vc] < cycle - SRC_SETTLE;

        if (!stalled) src_stall[port][vc] = 0;
        else if (src_stall_packet[port][vc] == packet) src_stall[port][vc]++;
        else src_stall[port][vc] = 1;
        src_stall_packet[port][vc] = stalled ? packet : -1;

        if (xsch_tmo_src_run[port][vc] && fresh_settled) begin
          fail($sformatf("source timer of (%0d,%0d) runs with a word buffered that no branch has received",
                         port, vc));
        end
        if (src_stall[port][vc] > SRC_SETTLE) begin
          count_src_stalls++;
          if (!xsch_tmo_src_run[port][vc]) begin
            fail($sformatf("source timer of (%0d,%0d) stopped %0d cycles into a stall of packet %0d",
                           port, vc, src_stall[port][vc], packet));
          end
        end
      end
    end
  endtask

  // A timer expires once per run of its condition; the expiry leaves at
  // most one per port and cycle
  task automatic run_timers();
    for (int port = 0; port < port_count; port++) begin
      close_d[port] = '0;
      abort_d[port] = '0;
      for (int vc = 0; vc < vc_count; vc++) begin
        logic restart;
        // A close of an owed second word starts the timer again
        restart = tmo_xsch_close[port].valid && tmo_xsch_close[port].second &&
                  int'(tmo_xsch_close[port].out_vc) == vc;
        if (xsch_tmo_sink_run[port][vc] && port_up[port] && !restart) begin
          sink_count[port][vc]++;
          if (sink_limit > 0 && sink_count[port][vc] == sink_limit) sink_pending[port][vc] = 1;
        end else begin
          sink_count[port][vc]   = 0;
          sink_pending[port][vc] = 1'b0;
        end
        if (xsch_tmo_src_run[port][vc]) begin
          src_count[port][vc]++;
          if (src_limit > 0 && src_count[port][vc] == src_limit) src_pending[port][vc] = 1'b1;
        end else begin
          src_count[port][vc]   = 0;
          src_pending[port][vc] = 1'b0;
        end
      end
      for (int vc = 0; vc < vc_count; vc++) begin
        if (sink_pending[port][vc] && !close_d[port].valid) begin
          close_d[port]          = '{valid: 1'b1, second: xsch_tmo_sink_second[port][vc],
                                     out_vc: VC_W'(vc)};
          sink_pending[port][vc] = 1'b0;
        end
        if (src_pending[port][vc] && !abort_d[port].valid) begin
          abort_d[port]         = '{valid: 1'b1, vc: VC_W'(vc)};
          src_pending[port][vc] = 1'b0;
        end
      end
      if (!port_up_d[port]) close_d[port] = '0;
    end
  endtask

  // A close, an abort or a port loss aimed at the second-iteration grant of
  // a VC that asks early in the same cycle. It reaches the grant at its
  // commit, or with a port loss one cycle later, the early grant behind it.
  task automatic strike();
    for (int port = 0; port < port_count; port++) begin
      if (down_next[port]) begin
        down_next[port] = 1'b0;
        if (down_left[port] == 0) down_left[port] = $urandom_range(12, 2);
        port_up_d[port] = 1'b0;
        close_d[port]   = '0;
        credit_d[port]  = '0;
        return_d[port]  = '0;
        count_strikes[3]++;
      end
    end
    for (int in_port = 0; in_port < port_count; in_port++) begin
      fin_grant_t grant;
      int         vc;
      int         out;
      int         kind;
      grant = u_dut.final_d[in_port];
      vc    = int'(grant.grant.vc);
      if (u_dut.first_q[in_port].valid || !grant.grant.valid || grant.grant.killed ||
          !u_dut.rec_d[in_port][vc].early || u_dut.rec_d[in_port][vc].req == '0 ||
          !chance(strike_pct)) begin
        continue;
      end
      out = -1;
      for (int j = 0; j < port_count; j++) if (grant.grant.outs[j]) out = j;
      if (out < out_lo || out > out_hi || !port_up_d[out]) continue;
      kind = $urandom_range(3);
      unique case (kind)
        0: begin
          if (close_d[out].valid) continue;
          close_d[out] = '{valid: 1'b1, second: 1'b0, out_vc: grant.out_vc[out]};
        end
        1: begin
          if (abort_d[in_port].valid) continue;
          abort_d[in_port] = '{valid: 1'b1, vc: VC_W'(vc)};
        end
        2: begin
          down_left[out] = $urandom_range(12, 2);
          port_up_d[out] = 1'b0;
          close_d[out]   = '0;
          credit_d[out]  = '0;
          return_d[out]  = '0;
        end
        default: begin
          down_next[out] = 1'b1;
          continue;
        end
      endcase
      count_strikes[kind]++;
    end
  endtask

  // The same cuts a cycle earlier, in the cycle in which a VC's request
  // that its input left to iteration 2 may win there and the VC forms its
  // early request. The request is for a body word of one branch, and the
  // cut lands on that branch, its VC or its port. A strike meets its target
  // when iteration 2 grants that VC in the cycle of the cut.
  task automatic strike_pending();
    for (int in_port = 0; in_port < port_count; in_port++) begin
      int vc;
      if (strike_vc[in_port] < 0) continue;
      vc = strike_vc[in_port];
      strike_vc[in_port] = -1;
      if (u_dut.final_d[in_port].grant.valid && int'(u_dut.final_d[in_port].grant.vc) == vc &&
          u_dut.rec_d[in_port][vc].early) begin
        count_strike_meets++;
      end
    end
    for (int in_port = 0; in_port < port_count; in_port++) begin
      req_rec_t             rec;
      logic [NUM_PORTS-1:0] taken;
      int                   vc;
      int                   out;
      int                   kind;
      if (u_dut.first_d[in_port].valid || !chance(strike_pct)) continue;
      vc = -1;
      for (int v = 0; v < vc_count; v++) begin
        rec = u_dut.rec_d[in_port][v];
        if ($onehot(rec.req) && !rec.head && !rec.tail) vc = v;
      end
      if (vc < 0) continue;
      rec   = u_dut.rec_d[in_port][vc];
      taken = '0;
      for (int i = 0; i < port_count; i++) taken |= u_dut.first_d[i].outs;
      out = -1;
      for (int j = 0; j < port_count; j++) if (rec.req[j]) out = j;
      if (taken[out] || out < out_lo || out > out_hi || !port_up_d[out]) continue;
      kind = $urandom_range(2);
      unique case (kind)
        0: begin
          if (close_d[out].valid) continue;
          close_d[out] = '{valid: 1'b1, second: 1'b0, out_vc: rec.out_vc[out]};
        end
        1: begin
          if (abort_d[in_port].valid) continue;
          abort_d[in_port] = '{valid: 1'b1, vc: VC_W'(vc)};
        end
        default: begin
          down_left[out] = $urandom_range(12, 2);
          port_up_d[out] = 1'b0;
          close_d[out]   = '0;
          credit_d[out]  = '0;
          return_d[out]  = '0;
        end
      endcase
      strike_vc[in_port] = vc;
      count_strikes[4+kind]++;
    end
  endtask

  // Directed stimulus, taken at the next edge
  task automatic inject();
    for (int port = 0; port < port_count; port++) begin
      if (inject_down[port]) begin
        inject_down[port] = 1'b0;
        port_up_d[port]   = 1'b0;
        close_d[port]     = '0;
        credit_d[port]    = '0;
        return_d[port]    = '0;
      end
      if (inject_close[port].valid) begin
        close_d[port]      = inject_close[port];
        inject_close[port] = '0;
      end
      if (inject_abort[port].valid) begin
        abort_d[port]      = inject_abort[port];
        inject_abort[port] = '0;
      end
    end

    // The payment and the tail are read from the matcher's commit stage, to
    // land the close or abort in the cycle after them
    if (aim_paid >= 0 && u_dut.paid_valid[aim_paid] && u_dut.pay_final_q[aim_paid].second) begin
      close_d[aim_paid] = '{valid: 1'b1, second: 1'b1, out_vc: u_dut.pay_final_q[aim_paid].out_vc};
      aim_paid          = -1;
    end
    if (aim_tail_port >= 0 && u_dut.release_d[aim_tail_port].valid &&
        int'(u_dut.release_d[aim_tail_port].out_vc) == aim_tail_vc) begin
      abort_d[aim_abort_port] = '{valid: 1'b1, vc: VC_W'(aim_abort_vc)};
      aim_tail_port           = -1;
    end
  endtask

  task automatic choose_stimulus();
    for (int port = 0; port < port_count; port++) begin
      if (down_left[port] > 0) begin
        down_left[port]--;
      end else if (disturb && port >= out_lo && port <= out_hi && odds(drop_odds)) begin
        down_left[port] = $urandom_range(20, 2);
      end
      port_up_d[port] = down_left[port] == 0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (veto_left[port][bank] > 0) begin
          veto_left[port][bank]--;
        end else if (disturb && odds(veto_odds)) begin
          veto_left[port][bank] = $urandom_range(6, 1);
        end
        veto_d[port][bank] = veto_left[port][bank] > 0;
      end
      for (int vc = 0; vc < vc_count; vc++) begin
        if (starve_left[port][vc] > 0) begin
          starve_left[port][vc]--;
        end else if (disturb && odds(starve_odds)) begin
          starve_left[port][vc] = $urandom_range(60, 5);
        end
        credit_d[port][vc] = port_up_d[port] && port_up[port] && !hold[port][vc] &&
            starve_left[port][vc] == 0 && credits[port][vc] < cap[port][vc] &&
            chance(credit_pct);
        return_d[port][vc] = 1'b0;
        if (returnable[port][vc] > 0 && port_up_d[port] && port_up[port] && !hold[port][vc] &&
            chance(return_pct)) begin
          return_d[port][vc] = 1'b1;
          returnable[port][vc]--;
          count_returns++;
        end
      end
    end
  endtask

  task automatic build_inputs();
    for (int port = 0; port < port_count; port++) begin
      for (int vc = 0; vc < vc_count; vc++) begin
        int shown;
        conn_d[port][vc] = '0;
        next_d[port][vc] = '0;
        if (current[port][vc] >= 0) begin
          packet_rec_t packet;
          packet = packets[current[port][vc]];
          conn_d[port][vc].valid    = 1'b1;
          conn_d[port][vc].mcast    = packet.mcast;
          conn_d[port][vc].branches = live_branches(current[port][vc]);
          conn_d[port][vc].out_vc   = packet.out_vc;
          conn_d[port][vc].del_mask = packet.del & packet.branches;
        end
        if (upcoming[port][vc] >= 0) begin
          packet_rec_t packet;
          packet = packets[upcoming[port][vc]];
          next_d[port][vc].valid    = 1'b1;
          next_d[port][vc].mcast    = packet.mcast;
          next_d[port][vc].branches = live_branches(upcoming[port][vc]);
          next_d[port][vc].out_vc   = packet.out_vc;
          next_d[port][vc].del_mask = packet.del & packet.branches;
        end
        shown = 0;
        for (int k = 0; k < WIN_DEPTH; k++) begin
          win_d[port][vc][k] = '0;
          if (k < buffer_q[port][vc].size() && k == shown) begin
            int id;
            id = buffer_q[port][vc][k];
            // A descriptor read from the link RAM joins the window a cycle
            // after the entries before it
            if (late_fill && k > 0 && words[id].window_cycle < 0 && chance(50)) begin
              count_late_words++;
              // A body word of one branch waits for the word after it
              if (!packets[words[id].packet].mcast && !words[id-1].head && !words[id-1].tail &&
                  !words[id].tail && words[id-1].packet == words[id].packet) begin
                count_late_pairs++;
              end
              continue;
            end
            shown++;
            win_d[port][vc][k].valid           = 1'b1;
            win_d[port][vc][k].desc.addr       = BUF_ADDR_W'(words[id].addr);
            win_d[port][vc][k].desc.head       = words[id].head;
            win_d[port][vc][k].desc.addr_byte  = words[id].addr_byte;
            win_d[port][vc][k].desc.tail       = words[id].tail;
            win_d[port][vc][k].desc.tail_past0 = words[id].tail_past0;
            if (words[id].window_cycle < 0) words[id].window_cycle = cycle + 1;
          end
        end
        more_d[port][vc] = buffer_q[port][vc].size() > shown;
      end
    end
  endtask

  // ==========================================================================
  // One cycle
  // ==========================================================================
  // Outputs are sampled at the falling edge, the models run the end of the
  // cycle, and their flops take the new inputs at the next rising edge
  function automatic string grant_text(input out_grant_t grant);
    return $sformatf("%s from (%0d,%0d) to VC %0d head %0d tail %0d past0 %0d del %0d",
                     grant.kind.name(), grant.in_port, grant.in_vc, grant.out_vc, grant.head,
                     grant.tail, grant.tail_past0, grant.del);
  endfunction

  // Every valid output of a cycle, for reducing a failure to a short case
  function automatic void trace_cycle();
    for (int port = 0; port < port_count; port++) begin
      if (xsch_ibuf_rd_s6[port].valid) begin
        $display("%0d read    port %0d: VC %0d address %0d", cycle, port,
                 xsch_ibuf_rd_s6[port].vc, xsch_ibuf_rd_s6[port].addr);
      end
      if (xsch_ibuf_commit_s7[port].valid) begin
        $display("%0d commit  port %0d: VC %0d", cycle, port, xsch_ibuf_commit_s7[port].vc);
      end
      if (xsch_xbar_grant_s7[port].valid) begin
        $display("%0d grant   port %0d: %s", cycle, port, grant_text(xsch_xbar_grant_s7[port]));
      end
      if (xsch_conn_release_s7[port].valid) begin
        $display("%0d release port %0d: VC %0d", cycle, port, xsch_conn_release_s7[port].out_vc);
      end
      if (xsch_conn_done_s7[port].valid) begin
        $display("%0d done    port %0d: VC %0d", cycle, port, xsch_conn_done_s7[port].vc);
      end
      if (tmo_xsch_close[port].valid) begin
        $display("%0d close   port %0d: VC %0d", cycle, port, tmo_xsch_close[port].out_vc);
      end
      if (tmo_xsch_abort[port].valid) begin
        $display("%0d abort   port %0d: VC %0d", cycle, port, tmo_xsch_abort[port].vc);
      end
      if (!port_up[port]) $display("%0d down    port %0d", cycle, port);
      for (int vc = 0; vc < vc_count; vc++) begin
        if (codec_xsch_credit[port][vc] || txp_xsch_credit_return[port][vc]) begin
          $display("%0d credit  (%0d,%0d) codec %0d return %0d", cycle, port, vc,
                   codec_xsch_credit[port][vc], txp_xsch_credit_return[port][vc]);
        end
      end
    end
  endfunction

  task automatic model_cycle();
    if (cycle >= trace_from && cycle <= trace_to) trace_cycle();
    for (int port = 0; port < port_count; port++) begin
      for (int vc = 0; vc < vc_count; vc++) begin
        tail_seen[port][vc] = 1'b0;
        paid_seen[port][vc] = 1'b0;
      end
    end
    if (watch_port >= 0) run_log[cycle] = xsch_tmo_sink_run[watch_port][watch_vc];
    for (int port = 0; port < port_count; port++) check_read(port);
    check_grants();
    check_read_outcomes();
    check_commits();
    process_releases();
    process_done();
    process_commits();
    process_cuts();
    process_lost();
    process_spills();
    count_credits();
    veto_prev = ibuf_xsch_bank_veto;
    choose_stimulus();
    check_source_run();
    run_timers();
    strike();
    strike_pending();
    inject();
    arrive();
    allocate();
    build_inputs();
    if (cycle - last_progress > STALL_CYCLES) begin
      dump_state();
      fail("no progress");
    end
    for (int port = 0; port < port_count; port++) begin
      early_slot[port] = u_dut.final_q[port].early && u_dut.live[port] &&
                         !u_dut.final_q[port].grant.pop_only;
      if (u_dut.final_q[port].grant.valid && u_dut.final_q[port].early && !u_dut.live[port]) begin
        count_early_cancel++;
      end
    end
    quiet_count = idle() && !any_activity() ? quiet_count + 1 : 0;
    if (quiet_count >= QUIET_CYCLES && (xsch_tmo_src_run != '0 || xsch_tmo_sink_run != '0)) begin
      fail("timer run on an idle matcher");
    end
    cycle++;
  endtask

  always @(negedge clk) begin
    if (model_on) model_cycle();
  end

  task automatic step();
    @(posedge clk);
  endtask

  function automatic void dump_state();
    for (int port = 0; port < port_count; port++) begin
      for (int vc = 0; vc < vc_count; vc++) begin
        if (live_q[port][vc].size() > 0 || buffer_q[port][vc].size() > 0 ||
            future_q[port][vc].size() > 0) begin
          $display("input VC (%0d,%0d): live %0d buffered %0d future %0d current %0d next %0d",
                   port, vc, live_q[port][vc].size(), buffer_q[port][vc].size(),
                   future_q[port][vc].size(), current[port][vc], upcoming[port][vc]);
          if (current[port][vc] >= 0) begin
            $display("  branches %b cut %b released %b, %0d words",
                     packets[current[port][vc]].branches, packets[current[port][vc]].cut,
                     packets[current[port][vc]].released, packets[current[port][vc]].length);
            for (int j = 0; j < port_count; j++) begin
              if (packets[current[port][vc]].branches[j]) begin
                $display("  port %0d: %0d words sent", j, sent[current[port][vc]][j]);
              end
            end
          end
        end
        if (owner[port][vc] >= 0 || eep_owed[port][vc] > 0 || second_owed[port][vc] > 0) begin
          $display("output VC (%0d,%0d): owner %0d credits %0d eep %0d second %0d", port, vc,
                   owner[port][vc], credits[port][vc], eep_owed[port][vc],
                   second_owed[port][vc]);
        end
      end
    end
  endfunction

  function automatic bit any_activity();
    for (int port = 0; port < port_count; port++) begin
      if (xsch_ibuf_rd_s6[port].valid || xsch_ibuf_commit_s7[port].valid ||
          xsch_conn_release_s7[port].valid || xsch_conn_done_s7[port].valid ||
          xsch_xbar_grant_s7[port].valid) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit idle();
    for (int port = 0; port < port_count; port++) begin
      for (int vc = 0; vc < vc_count; vc++) begin
        if (future_q[port][vc].size() > 0 || live_q[port][vc].size() > 0 ||
            buffer_q[port][vc].size() > 0 || arriving[port][vc] >= 0 ||
            eep_owed[port][vc] > 0 || second_owed[port][vc] > 0) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // Phases
  // ==========================================================================
  task automatic set_defaults(input string name);
    phase_name   = name;
    in_lo        = 1;
    in_hi        = NUM_PORTS - 1;
    out_lo       = 1;
    out_hi       = NUM_PORTS - 1;
    vcs_used     = NUM_VCS;
    out_vcs_used = NUM_VCS;
    len_min      = 1;
    len_max      = 12;
    mcast_pct    = 0;
    del_pct      = 0;
    arrive_pct   = 100;
    pause_odds   = 0;
    credit_pct   = 100;
    cap_min      = 4;
    cap_max      = 8;
    starve_odds  = 0;
    return_pct   = 0;
    veto_odds    = 0;
    drop_odds    = 0;
    alloc_pct    = 100;
    sink_limit   = 0;
    src_limit    = 0;
    fixed_map    = 1'b0;
    disturb      = 1'b0;
    strike_pct   = 0;
    late_fill    = 1'b0;
    for (int port = 0; port < port_count; port++) begin
      for (int vc = 0; vc < vc_count; vc++) hold[port][vc] = 1'b0;
    end
  endtask

  task automatic set_caps();
    for (int port = 0; port < port_count; port++) begin
      for (int vc = 0; vc < vc_count; vc++) cap[port][vc] = $urandom_range(cap_max, cap_min);
    end
  endtask

  task automatic fill(input int per_vc);
    for (int port = in_lo; port <= in_hi; port++) begin
      for (int vc = 0; vc < vcs_used; vc++) begin
        repeat (per_vc) random_packet(port, vc);
      end
    end
  endtask

  // Quiet the disturbances, return credits and wait for every packet,
  // owed EEP and second word to leave
  task automatic drain();
    disturb    = 1'b0;
    sink_limit = 0;
    src_limit  = 0;
    credit_pct = 100;
    strike_pct = 0;
    for (int port = 0; port < port_count; port++) begin
      down_left[port] = 0;
      down_next[port] = 1'b0;
      for (int vc = 0; vc < vc_count; vc++) begin
        hold[port][vc]        = 1'b0;
        starve_left[port][vc] = 0;
        pause_left[port][vc]  = 0;
        if (cap[port][vc] < 2) cap[port][vc] = 2;
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) veto_left[port][bank] = 0;
    end
    for (int n = 0; quiet_count < QUIET_CYCLES; n++) begin
      if (n > DRAIN_CYCLES) begin
        dump_state();
        fail("traffic did not drain");
      end
      step();
    end
    for (int port = 0; port < port_count; port++) begin
      for (int vc = 0; vc < vc_count; vc++) begin
        if (current[port][vc] >= 0 || upcoming[port][vc] >= 0 || owner[port][vc] >= 0) begin
          fail($sformatf("connection or owner left after the drain at (%0d,%0d)", port, vc));
        end
      end
    end
    $display("tb_xsch: phase %s drained at cycle %0d", phase_name, cycle);
  endtask

  task automatic run_traffic(input int per_vc);
    set_caps();
    fill(per_vc);
    while (!idle()) begin
      step();
      if (cycle > WATCHDOG_CYCLES) fail("phase ran too long");
    end
    drain();
  endtask

  // --------------------------------------------------------------------------
  // Latency on an idle matcher
  // --------------------------------------------------------------------------
  task automatic directed_latency();
    int     packet;
    int     id;
    longint seen;
    longint read_at;
    longint commit_at;
    longint grant_at;
    logic [NUM_PORTS-1:0][VC_W-1:0] out_vc;
    set_defaults("latency");
    set_caps();
    out_vc    = '0;
    out_vc[5] = VC_W'(4);
    repeat (10) step();
    packet = new_packet(3, 2, 1, NUM_PORTS'(1 << 5), out_vc, '0, 1);
    id     = packets[packet].first;
    clear_marks();
    repeat (20) step();
    read_at   = first_read[3];
    commit_at = first_commit[3];
    grant_at  = first_grant[5];
    seen = words[id].window_cycle;
    if (packets[packet].conn_cycle != seen) fail("latency: connection and word not together");
    $display("LATENCY word and connection in %0d, read %0d, commit %0d, grant %0d", seen,
             read_at, commit_at, grant_at);
    if (read_at != seen + 1 || commit_at != seen + 2 || grant_at != seen + 3) begin
      fail("latency: expected read, commit and grant one, two and three cycles after");
    end
    drain();
  endtask

  // --------------------------------------------------------------------------
  // One VC: long packets at one word per cycle, then short packets passing
  // straight to one output VC and alternating between two
  // --------------------------------------------------------------------------
  task automatic measure_one_vc(input string name, input int length, input int count,
                                input bit alternate, output real rate);
    logic [NUM_PORTS-1:0][VC_W-1:0] out_vc;
    int     grants_before;
    set_defaults(name);
    cap_min = 8;
    cap_max = 8;
    set_caps();
    out_vc = '0;
    for (int n = 0; n < count; n++) begin
      out_vc[6] = VC_W'((alternate && n % 2 == 1) ? 5 : 3);
      void'(new_packet(2, 0, length, NUM_PORTS'(1 << 6), out_vc, '0, -1));
    end
    grants_before = slots_used[6];
    clear_marks();
    while (!idle()) step();
    drain();
    rate = real'(slots_used[6] - grants_before) / real'(last_grant[6] - first_grant[6] + 1);
    $display("RATE one VC, %0s: %0d grants in %0d cycles, %0.3f words per cycle", name,
             slots_used[6] - grants_before, last_grant[6] - first_grant[6] + 1, rate);
  endtask

  // --------------------------------------------------------------------------
  // Owed EEP with credits withheld and returned
  // --------------------------------------------------------------------------
  // Input VC (4,1) owns output VC (7,2) and starves, its sink timer closes
  // it, and input VC (8,2) waits for the same output VC. The EEP must wait
  // for a credit and go ahead of the new owner, while other VCs of port 7
  // keep flowing. The new owner's head is deleted and takes no credit, but
  // it waits behind the EEP, so its own sink timer must close it too.
  task automatic directed_owed_eep();
    logic [NUM_PORTS-1:0][VC_W-1:0] out_vc;
    int     behind;
    int     eeps_before;
    int     others_before;
    int     closes_before;
    longint held_from;
    set_defaults("owed_eep");
    set_caps();
    sink_limit = 10;
    out_vc = '0;
    out_vc[7] = VC_W'(2);
    for (int port = 0; port < port_count; port++) begin
      for (int vc = 0; vc < vc_count; vc++) cap[port][vc] = 2;
    end
    void'(new_packet(4, 1, 40, NUM_PORTS'(1 << 7), out_vc, '0, -1));
    repeat (12) step();
    hold[7][2] = 1'b1;
    behind = new_packet(8, 2, 6, NUM_PORTS'(1 << 7), out_vc, NUM_PORTS'(1 << 7), 1);
    for (int vc = 0; vc < vc_count; vc++) begin
      if (vc == 2) continue;
      out_vc[7] = VC_W'(vc);
      void'(new_packet(5, vc, 200, NUM_PORTS'(1 << 7), out_vc, '0, -1));
    end
    eeps_before   = count_eeps;
    closes_before = count_closes;
    others_before = slots_used[7];
    held_from     = cycle;
    repeat (150) step();
    if (count_closes == closes_before) fail("owed EEP: the sink timer never closed (7,2)");
    if (count_eeps != eeps_before) fail("owed EEP: EEP granted while credits were held");
    if (eep_owed[7][2] == 0) fail("owed EEP: no EEP owed after the close");
    if (!packets[behind].cut[7]) fail("owed EEP: the owner waiting behind the EEP was never closed");
    if (count_closes - closes_before < 2) fail("owed EEP: fewer than two closes of (7,2)");
    if (slots_used[7] - others_before < 135) begin
      fail($sformatf("owed EEP: port 7 used only %0d of 150 slots",
                     slots_used[7] - others_before));
    end
    $display("tb_xsch: owed EEP held %0d cycles, port 7 used %0d of 150 slots meanwhile",
             cycle - held_from, slots_used[7] - others_before);
    sink_limit = 0;
    hold[7][2] = 1'b0;
    drain();
    if (count_eeps == eeps_before) fail("owed EEP: never granted");
  endtask

  // --------------------------------------------------------------------------
  // Late branch of a stalled multicast
  // --------------------------------------------------------------------------
  // Input VC (3,1) multicasts to ports 5 and 6 and stops with one word more
  // than output VC (6,2) has credits for, so port 5 takes every word and
  // port 6 waits for the last one. The credit is given a number of cycles
  // later. The run condition holds from the last word on port 5 until the
  // source sends again, across the late grant and the commit it brings.
  task automatic directed_late_branch(input int delay);
    logic [NUM_PORTS-1:0][VC_W-1:0] out_vc;
    int     packet;
    int     stop_at;
    int     last_id;
    int     late_before;
    longint early_at;
    longint late_at;
    longint run_from;
    set_defaults("late_branch");
    cap[5][2] = 8;
    cap[6][2] = 3;
    repeat (4) step();
    hold[6][2] = 1'b1;
    repeat (3) step();
    out_vc    = '0;
    out_vc[5] = VC_W'(2);
    out_vc[6] = VC_W'(2);
    stop_at = credits[6][2] + 1;
    packet  = new_packet(3, 1, stop_at + 4, NUM_PORTS'((1 << 5) | (1 << 6)), out_vc, '0, -1);
    last_id = packets[packet].first + stop_at - 1;
    late_before = count_src_late;
    while (packets[packet].arrived < stop_at) step();
    pause_left[3][1] = 1 << 20;

    for (int n = 0; !words[last_id].delivered[5]; n++) begin
      if (n > 200) fail("late branch: port 5 never took the last word");
      step();
    end
    early_at = cycle - 1;
    repeat (delay) step();
    if (words[last_id].delivered[6]) fail("late branch: port 6 took the last word without credit");
    hold[6][2] = 1'b0;
    for (int n = 0; !words[last_id].delivered[6]; n++) begin
      if (n > 200) fail("late branch: port 6 never took the last word");
      step();
    end
    late_at = cycle - 1;
    repeat (20) step();

    // The run holds from at most SRC_SETTLE cycles after the early word
    run_from = cycle - longint'(src_count[3][1]);
    $display("tb_xsch: late branch after %0d cycles: early word %0d, late word %0d, run from %0d",
             delay, early_at, late_at, run_from);
    if (run_from > early_at + SRC_SETTLE) begin
      fail($sformatf("late branch: source run held only from cycle %0d, early word in %0d",
                     run_from, early_at));
    end
    if (count_src_late == late_before) fail("late branch: no late grant while the run held");

    pause_left[3][1] = 0;
    drain();
    if (!packets[packet].finished || packets[packet].discard) begin
      fail("late branch: packet did not pass whole");
    end
  endtask

  // --------------------------------------------------------------------------
  // Owner-word close after an abort of the same branch
  // --------------------------------------------------------------------------
  // Input VC (3,1) owns output VC (5,2) and starves on it, so its sink run
  // holds. An abort closes the branch, and an owner-word close of (5,2)
  // lands gap cycles later. In the abort's own cycle the two close the
  // branch once. One cycle later the close is void, because it was raised
  // before the abort. The sink run drops in the cycle after the abort, so
  // the timer sends no close later than that, and the checker requires an
  // EEP only for a closed use.
  task automatic directed_close_after_abort(input int gap);
    logic [NUM_PORTS-1:0][VC_W-1:0] out_vc;
    int     packet;
    int     expected;
    int     eeps_before;
    int     voids_before;
    longint abort_at;
    set_defaults($sformatf("close %0d after abort", gap));
    set_caps();
    out_vc     = '0;
    out_vc[5]  = VC_W'(2);
    hold[5][2] = 1'b1;
    packet = new_packet(3, 1, 24, NUM_PORTS'(1 << 5), out_vc, '0, -1);
    for (int n = 0; !(current[3][1] == packet && sent[packet][5] > 0 && credits[5][2] == 0 &&
                      sink_run_prev[5][2]); n++) begin
      if (n > 300) fail("close after abort: (3,1) never starved on (5,2)");
      step();
    end
    repeat (4) step();

    expected     = 1;
    eeps_before  = count_eeps;
    voids_before = count_void_owner;
    watch_port   = 5;
    watch_vc     = 2;
    run_log.delete();
    abort_at = cycle + 1;
    inject_abort[3] = '{valid: 1'b1, vc: VC_W'(1)};
    if (gap == 0) inject_close[5] = '{valid: 1'b1, second: 1'b0, out_vc: VC_W'(2)};
    step();
    if (gap > 0) begin
      repeat (gap - 1) step();
      inject_close[5] = '{valid: 1'b1, second: 1'b0, out_vc: VC_W'(2)};
      step();
    end
    repeat (6) step();
    watch_port = -1;

    if (!run_log.exists(abort_at) || !run_log[abort_at]) begin
      fail("close after abort: sink run of (5,2) low in the abort's cycle");
    end
    if (run_log[abort_at + 1]) fail("close after abort: sink run of (5,2) held after the abort");
    if (eep_owed[5][2] != expected) begin
      fail($sformatf("close %0d after abort: model owes %0d EEPs, expected %0d", gap,
                     eep_owed[5][2], expected));
    end
    if (count_void_owner - voids_before != (gap == 1 ? 1 : 0)) begin
      fail($sformatf("close %0d after abort: %0d void closes", gap,
                     count_void_owner - voids_before));
    end
    hold[5][2] = 1'b0;
    drain();
    if (count_eeps - eeps_before != expected) begin
      fail($sformatf("close %0d after abort: %0d EEPs on (5,2), expected %0d", gap,
                     count_eeps - eeps_before, expected));
    end
    $display("tb_xsch: close %0d cycles after an abort of (5,2): %0d EEPs, run dropped in cycle %0d",
             gap, expected, abort_at + 1);
  endtask

  // --------------------------------------------------------------------------
  // Second-word close after the word has ended
  // --------------------------------------------------------------------------
  // The deleted tail of a packet of (3,1) owes its second word on (5,2). A
  // second-word close lands in the cycle after the word is paid, or after
  // port 5 goes down for one cycle while the word waits without a credit.
  // Either way the word has gone, so the close drops nothing and owes no
  // EEP.
  task automatic directed_second_after_end(input bit port_loss);
    logic [NUM_PORTS-1:0][VC_W-1:0] out_vc;
    int     packet;
    int     eeps_before;
    int     voids_before;
    int     drops_before;
    string  what;
    what = port_loss ? "second close after a port loss" : "second close after its payment";
    set_defaults(what);
    set_caps();
    out_vc    = '0;
    out_vc[5] = VC_W'(2);
    eeps_before  = count_eeps;
    voids_before = count_void_second;
    drops_before = count_second_drop;

    if (port_loss) begin
      owe_second_on_five(what);
      inject_down[5] = 1'b1;
      step();
      inject_close[5] = '{valid: 1'b1, second: 1'b1, out_vc: VC_W'(2)};
      step();
    end else begin
      aim_paid = 5;
      packet   = new_packet(3, 1, 2, NUM_PORTS'(1 << 5), out_vc, NUM_PORTS'(1 << 5), 1);
      for (int n = 0; aim_paid >= 0; n++) begin
        if (n > 300) fail($sformatf("%s: second word never paid", what));
        step();
      end
      step();
    end
    repeat (6) step();

    if (count_void_second - voids_before != 1) fail($sformatf("%s: close not void", what));
    if (count_second_drop != drops_before || eep_owed[5][2] != 0) begin
      fail($sformatf("%s: model dropped a word or owes %0d EEPs", what, eep_owed[5][2]));
    end
    hold[5][2] = 1'b0;
    drain();

    // The model owes nothing, so the drain does not wait for a stray EEP
    repeat (40) step();
    if (count_eeps != eeps_before) begin
      fail($sformatf("%s: %0d EEPs granted, expected none", what, count_eeps - eeps_before));
    end
    $display("tb_xsch: %s was void", what);
  endtask

  // --------------------------------------------------------------------------
  // Second-word close meeting an abort of the new owner
  // --------------------------------------------------------------------------
  // Credits of (5,2) are held, and the deleted tail of a packet of (3,1)
  // takes the last one, so (5,2) owes its second word
  task automatic owe_second_on_five(input string what);
    logic [NUM_PORTS-1:0][VC_W-1:0] out_vc;
    int packet;
    int fill_words;
    out_vc     = '0;
    out_vc[5]  = VC_W'(2);
    hold[5][2] = 1'b1;
    repeat (4) step();
    fill_words = credits[5][2] - 1;
    if (fill_words > 0) begin
      void'(new_packet(3, 1, fill_words, NUM_PORTS'(1 << 5), out_vc, '0, -1));
    end
    packet = new_packet(3, 1, 2, NUM_PORTS'(1 << 5), out_vc, NUM_PORTS'(1 << 5), 1);
    for (int n = 0; !(packets[packet].finished && second_owed[5][2] > 0); n++) begin
      if (n > 300) fail($sformatf("%s: no second word owed on (5,2)", what));
      step();
    end
    repeat (6) step();
    if (second_owed[5][2] != 1 || credits[5][2] != 0) begin
      fail($sformatf("%s: (5,2) owes %0d second words with %0d credits", what,
                     second_owed[5][2], credits[5][2]));
    end
  endtask

  // A one-word multicast to (5,2) and (6,2) becomes the new owner of (5,2).
  // Port 6 takes the word and port 5 waits behind the owed word, so the
  // source timer of its input VC runs, as it must for an abort to be sent.
  task automatic own_five(input string what, input int in_port, input int in_vc,
                          output int packet);
    logic [NUM_PORTS-1:0][VC_W-1:0] out_vc;
    out_vc    = '0;
    out_vc[5] = VC_W'(2);
    out_vc[6] = VC_W'(2);
    packet = new_packet(in_port, in_vc, 1, NUM_PORTS'((1 << 5) | (1 << 6)), out_vc, '0, -1);
    for (int n = 0; !(owner[5][2] == vc_id(in_port, in_vc) &&
                      words[packets[packet].first].delivered[6] &&
                      xsch_tmo_src_run[in_port][in_vc]); n++) begin
      if (n > 300) begin
        fail($sformatf("%s: (%0d,%0d) never owned (5,2) with its source run", what, in_port,
                       in_vc));
      end
      step();
    end
    repeat (2) step();
    if (words[packets[packet].first].delivered[5]) fail($sformatf("%s: (5,2) sent a word", what));
  endtask

  // The close of the owed word lands offset cycles before the abort of the
  // new owner, so -1, 0 and 1 are a close after, with and before the abort.
  // The abort ends the owner's packet and the close that word's packet, each
  // with an EEP, and neither end voids the other, because the close is of
  // the owed word and the abort of the owner. The second word is never sent.
  task automatic directed_second_close_abort(input int offset);
    int     packet;
    int     eeps_before;
    int     seconds_before;
    int     voids_before;
    string  what;
    what = offset < 0 ? "second close a cycle after an abort" :
           offset > 0 ? "second close a cycle before an abort" : "second close with an abort";
    set_defaults(what);
    set_caps();
    owe_second_on_five(what);
    own_five(what, 4, 1, packet);
    if (!xsch_tmo_sink_run[5][2] || !xsch_tmo_sink_second[5][2]) begin
      fail($sformatf("%s: sink run of (5,2) not flagged for the second word", what));
    end

    eeps_before    = eep_slots[5][2];
    seconds_before = second_slots[5][2];
    voids_before   = count_void_owner + count_void_second;
    if (offset >= 0) inject_close[5] = '{valid: 1'b1, second: 1'b1, out_vc: VC_W'(2)};
    if (offset <= 0) inject_abort[4] = '{valid: 1'b1, vc: VC_W'(1)};
    step();
    if (offset > 0) inject_abort[4] = '{valid: 1'b1, vc: VC_W'(1)};
    if (offset < 0) inject_close[5] = '{valid: 1'b1, second: 1'b1, out_vc: VC_W'(2)};
    if (offset != 0) step();
    repeat (6) step();

    if (count_void_owner + count_void_second != voids_before) begin
      fail($sformatf("%s: a close was void", what));
    end
    if (!packets[packet].aborted || eep_owed[5][2] != 2 || second_owed[5][2] != 0 ||
        eep_owed[6][2] != 0) begin
      fail($sformatf("%s: model owes %0d EEPs and %0d second words on (5,2), %0d EEPs on (6,2)",
                     what, eep_owed[5][2], second_owed[5][2], eep_owed[6][2]));
    end
    if (eep_slots[5][2] != eeps_before) fail($sformatf("%s: EEP sent without a credit", what));

    hold[5][2] = 1'b0;
    for (int n = 0; eep_slots[5][2] - eeps_before < 2; n++) begin
      if (n > 300) begin
        fail($sformatf("%s: (5,2) sent %0d EEPs in 300 cycles, expected 2", what,
                       eep_slots[5][2] - eeps_before));
      end
      step();
    end
    drain();
    if (eep_slots[5][2] - eeps_before != 2 || second_slots[5][2] != seconds_before) begin
      fail($sformatf("%s: (5,2) sent %0d EEPs and %0d second words, expected 2 and none", what,
                     eep_slots[5][2] - eeps_before, second_slots[5][2] - seconds_before));
    end
    $display("tb_xsch: %s owed and sent two EEPs on (5,2)", what);
  endtask

  // --------------------------------------------------------------------------
  // Owed EEPs up to the hold-off
  // --------------------------------------------------------------------------
  // With the credits of (5,2) held and its second word owed, four new owners
  // are aborted in turn and a fifth is aborted with the close of the owed
  // word, so (5,2) owes six EEPs, one for each packet that ended on it. From
  // five owed the output VC takes no new owner, so a packet of (7,1) that
  // waits for it is connected only once the EEPs are paid down to four, and
  // its head follows the last of them. Every EEP must be sent once the
  // credits return, so a count that wrapped would show.
  task automatic directed_eep_hold_off();
    logic [NUM_PORTS-1:0][VC_W-1:0] out_vc;
    int     in_ports[5] = '{4, 4, 8, 8, 9};
    int     in_vcs[5]   = '{1, 3, 1, 3, 1};
    int     packet;
    int     waiter;
    int     eeps_before;
    int     seconds_before;
    int     expected;
    int     paid_at_connect;
    bit     connected;
    string  what;
    what = "EEP hold-off";
    set_defaults(what);
    set_caps();
    eeps_before    = eep_slots[5][2];
    seconds_before = second_slots[5][2];
    owe_second_on_five(what);

    for (int k = 0; k < 5; k++) begin
      own_five(what, in_ports[k], in_vcs[k], packet);
      if (xsch_conn_eep_full[5][2]) begin
        fail($sformatf("%s: (5,2) held off with %0d EEPs owed", what, eep_owed[5][2]));
      end
      inject_abort[in_ports[k]] = '{valid: 1'b1, vc: VC_W'(in_vcs[k])};
      if (k == 4) inject_close[5] = '{valid: 1'b1, second: 1'b1, out_vc: VC_W'(2)};
      step();
      repeat (6) step();
      expected = k < 4 ? k + 1 : 6;
      if (!packets[packet].aborted || eep_owed[5][2] != expected ||
          second_owed[5][2] != (k < 4 ? 1 : 0)) begin
        fail($sformatf("%s: after owner %0d the model owes %0d EEPs and %0d second words",
                       what, k + 1, eep_owed[5][2], second_owed[5][2]));
      end
    end
    if (!xsch_conn_eep_full[5][2]) begin
      fail($sformatf("%s: (5,2) not held off with %0d EEPs owed", what, eep_owed[5][2]));
    end

    // A packet that waits for (5,2) while it owes six
    out_vc    = '0;
    out_vc[5] = VC_W'(2);
    waiter = new_packet(7, 1, 3, NUM_PORTS'(1 << 5), out_vc, '0, -1);
    repeat (60) step();
    if (packets[waiter].granted || owner[5][2] >= 0) begin
      fail($sformatf("%s: (5,2) took a new owner with %0d EEPs owed", what, eep_owed[5][2]));
    end
    if (eep_slots[5][2] != eeps_before) fail($sformatf("%s: EEP sent without a credit", what));

    hold[5][2]      = 1'b0;
    connected       = 1'b0;
    paid_at_connect = 0;
    for (int n = 0; !packets[waiter].finished; n++) begin
      if (n > 600) begin
        fail($sformatf("%s: the waiting packet never passed, %0d EEPs sent on (5,2)", what,
                       eep_slots[5][2] - eeps_before));
      end
      if (packets[waiter].granted && !connected) begin
        connected       = 1'b1;
        paid_at_connect = eep_slots[5][2] - eeps_before;
        if (eep_owed[5][2] > 4) begin
          fail($sformatf("%s: (5,2) took a new owner with %0d EEPs owed", what,
                         eep_owed[5][2]));
        end
      end
      step();
    end
    drain();
    if (eep_slots[5][2] - eeps_before != 6 || second_slots[5][2] != seconds_before ||
        packets[waiter].discard) begin
      fail($sformatf("%s: (5,2) sent %0d EEPs and %0d second words for six closed packets", what,
                     eep_slots[5][2] - eeps_before, second_slots[5][2] - seconds_before));
    end
    $display("tb_xsch: %s: six EEPs owed on (5,2) and sent, new owner taken after %0d of them",
             what, paid_at_connect);
  endtask

  // --------------------------------------------------------------------------
  // Abort in the cycle after a branch's tail
  // --------------------------------------------------------------------------
  // Input VC (3,1) multicasts a three-word packet to output VCs (5,2), (6,2)
  // and (7,2), with two credits left on ports 6 and 7. Port 5 takes the
  // tail, then port 6 gets a credit and takes it too, while port 7 still
  // waits. An abort of (3,1) lands in the cycle after the
  // commit of the tail on port 6, as a source-stall expiry in the cycle of
  // that commit would. The branch to port 6 has ended with its tail, so the
  // abort closes the branch to port 7 alone and owes one EEP there.
  task automatic directed_abort_after_tail();
    logic [NUM_PORTS-1:0][VC_W-1:0] out_vc;
    int packet;
    int tail;
    int eeps_before;
    set_defaults("abort after a tail");
    set_caps();
    hold[6][2] = 1'b1;
    hold[7][2] = 1'b1;
    repeat (4) step();

    // Credits of (6,2) and (7,2) used up to two by packets of other inputs
    if (credits[6][2] < 2 || credits[7][2] < 2) fail("abort after a tail: too few credits");
    out_vc    = '0;
    out_vc[6] = VC_W'(2);
    if (credits[6][2] > 2) begin
      void'(new_packet(4, 1, credits[6][2] - 2, NUM_PORTS'(1 << 6), out_vc, '0, -1));
    end
    out_vc    = '0;
    out_vc[7] = VC_W'(2);
    if (credits[7][2] > 2) begin
      void'(new_packet(8, 1, credits[7][2] - 2, NUM_PORTS'(1 << 7), out_vc, '0, -1));
    end
    for (int n = 0; credits[6][2] > 2 || credits[7][2] > 2; n++) begin
      if (n > 300) fail("abort after a tail: credits of ports 6 and 7 not used up");
      step();
    end

    out_vc    = '0;
    out_vc[5] = VC_W'(2);
    out_vc[6] = VC_W'(2);
    out_vc[7] = VC_W'(2);
    packet = new_packet(3, 1, 3, NUM_PORTS'((1 << 5) | (1 << 6) | (1 << 7)), out_vc, '0, -1);
    tail   = packets[packet].first + 2;
    for (int n = 0; !words[tail].delivered[5]; n++) begin
      if (n > 300) fail("abort after a tail: port 5 never took the tail");
      step();
    end
    repeat (4) step();
    if (words[tail].delivered[6] || words[tail].delivered[7]) begin
      fail("abort after a tail: ports 6 or 7 took the tail without credit");
    end

    eeps_before    = count_eeps;
    aim_tail_port  = 6;
    aim_tail_vc    = 2;
    aim_abort_port = 3;
    aim_abort_vc   = 1;
    hold[6][2]     = 1'b0;
    for (int n = 0; aim_tail_port >= 0; n++) begin
      if (n > 300) fail("abort after a tail: port 6 never took the tail");
      step();
    end
    repeat (8) step();
    if (eep_owed[6][2] != 0 || eep_owed[7][2] != 1) begin
      fail($sformatf("abort after a tail: model owes %0d EEPs on (6,2) and %0d on (7,2)",
                     eep_owed[6][2], eep_owed[7][2]));
    end
    hold[7][2] = 1'b0;
    drain();
    if (count_eeps - eeps_before != 1) begin
      fail($sformatf("abort after a tail: %0d EEPs granted, expected one", count_eeps - eeps_before));
    end
    $display("tb_xsch: abort after the tail on port 6 closed port 7 alone");
  endtask

  // --------------------------------------------------------------------------
  // Throughput: eight inputs to eight outputs, credits always there
  // --------------------------------------------------------------------------
  task automatic measure_throughput(input int cycles, output real used);
    int start_slots [NUM_PORTS];
    int total;
    set_defaults("throughput");
    in_lo     = 1;
    in_hi     = 8;
    out_lo    = 1;
    out_hi    = 8;
    len_min   = 2;
    len_max   = 32;
    fixed_map = 1'b1;
    cap_min   = 8;
    cap_max   = 8;
    set_caps();
    fill((cycles + 1000) / 8 / 17 + 4);
    repeat (200) step();
    for (int port = 0; port < port_count; port++) start_slots[port] = slots_used[port];
    repeat (cycles) step();
    total = 0;
    for (int port = 1; port <= 8; port++) total += slots_used[port] - start_slots[port];
    used = 100.0 * real'(total) / real'(8 * cycles);
    $display("THROUGHPUT eight inputs to eight outputs: %0d of %0d slots used, %0.2f %%", total,
             8 * cycles, used);
    drain();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int unsigned seed;
    real         rate_long;
    real         rate_same;
    real         rate_alternate;
    real         used;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = -1;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = -1;
    void'($urandom(seed));

    port_count    = NUM_PORTS;
    vc_count      = NUM_VCS;
    cycle         = 0;
    model_on      = 1'b0;
    quiet_count   = 0;
    last_progress = 0;
    alloc_turn    = 0;
    num_words     = 0;
    num_packets   = 0;
    count_grants = 0;
    count_words = 0;
    count_seconds = 0;
    count_eeps = 0;
    count_del_heads = 0;
    count_partial = 0;
    count_pop_only = 0;
    count_cancelled = 0;
    count_port_cancel = 0;
    count_stray_cancel = 0;
    count_second_drop = 0;
    count_closes = 0;
    count_aborts = 0;
    count_drops = 0;
    count_spilled = 0;
    count_vetoed = 0;
    count_returns = 0;
    count_late_done = 0;
    count_close_free = 0;
    count_straight = 0;
    count_del_tail = '{default: 0};
    count_early = 0;
    count_early_next = 0;
    count_early_cancel = 0;
    count_strikes = '{default: 0};
    count_strike_meets = 0;
    count_late_pairs = 0;
    count_done_aborts = 0;
    count_late_words = 0;
    count_src_stalls = 0;
    count_src_late = 0;
    count_void_owner = 0;
    count_void_second = 0;
    count_run_drops = 0;
    aim_paid       = -1;
    aim_tail_port  = -1;
    aim_tail_vc    = 0;
    aim_abort_port = 0;
    aim_abort_vc   = 0;
    watch_port     = -1;
    watch_vc       = 0;
    for (int port = 0; port < port_count; port++) begin
      slots_used[port]   = 0;
      commit_check[port] = -1;
      early_slot[port]     = 1'b0;
      last_slot_word[port] = -1;
      last_slot_at[port]   = -100;
      down_next[port]      = 1'b0;
      strike_vc[port]      = -1;
      down_left[port]    = 0;
      port_was_up[port]  = 1'b1;
      inject_close[port] = '0;
      inject_abort[port] = '0;
      inject_down[port]  = 1'b0;
      free_addr[port].delete();
      for (int addr = 0; addr < BUF_WORDS; addr++) free_addr[port].push_back(addr);
      for (int vc = 0; vc < vc_count; vc++) begin
        arriving[port][vc]      = -1;
        current[port][vc]       = -1;
        upcoming[port][vc]      = -1;
        last_cut[port][vc]      = -100;
        done_at[port][vc]       = -100;
        last_port_cut[port]     = -100;
        spill_done[port][vc]    = -100;
        owner[port][vc]         = -1;
        free_since[port][vc]    = -100;
        credits[port][vc]       = 0;
        returnable[port][vc]    = 0;
        stream_open[port][vc]   = 1'b0;
        stream_source[port][vc] = -1;
        second_owed[port][vc]   = 0;
        eep_owed[port][vc]      = 0;
        sink_count[port][vc]    = 0;
        sink_pending[port][vc]  = 1'b0;
        src_count[port][vc]     = 0;
        src_pending[port][vc]   = 1'b0;
        src_stall[port][vc]     = 0;
        src_stall_packet[port][vc] = -1;
        starve_left[port][vc]   = 0;
        pause_left[port][vc]    = 0;
        owner_ended[port][vc]   = 1'b0;
        second_ended[port][vc]  = 1'b0;
        tail_seen[port][vc]     = 1'b0;
        paid_seen[port][vc]     = 1'b0;
        sink_run_prev[port][vc] = 1'b0;
        eep_slots[port][vc]     = 0;
        second_slots[port][vc]  = 0;
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) veto_left[port][bank] = 0;
    end
    for (int n = 0; n < 4; n++) begin
      for (int port = 0; port < port_count; port++) begin
        read_hist[n][port]   = '0;
        commit_hist[n][port] = '0;
      end
    end
    veto_prev = '0;
    clear_marks();
    set_defaults("reset");
    set_caps();

    // Reset with every input low
    conn_d    = '0;
    next_d    = '0;
    win_d     = '0;
    more_d    = '0;
    veto_d    = '0;
    credit_d  = '0;
    return_d  = '0;
    port_up_d = '1;
    close_d   = '0;
    abort_d   = '0;
    rst_n     = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    if (any_activity()) fail("output active in reset");
    rst_n = 1'b1;
    @(posedge clk);
    model_on = 1'b1;
    repeat (4) step();

    directed_latency();

    measure_one_vc("long packets", 200, 2, 1'b0, rate_long);
    if (rate_long < 0.99) fail("one VC of long packets misses one word per cycle");
    measure_one_vc("short packets to one output VC", 2, 100, 1'b0, rate_same);
    measure_one_vc("short packets to two output VCs", 2, 100, 1'b1, rate_alternate);

    // Unicast streams on every port at once
    set_defaults("unicast");
    run_traffic(12);

    // Multicast with credits starved down to one per output VC
    set_defaults("multicast");
    mcast_pct   = 70;
    len_max     = 8;
    cap_min     = 1;
    cap_max     = 2;
    credit_pct  = 30;
    out_vcs_used = 3;
    disturb     = 1'b1;
    starve_odds = 300;
    run_traffic(6);
    if (count_partial == 0) fail("multicast: no partial delivery");

    // Header deletion at every end-marker position
    set_defaults("deletion");
    del_pct      = 100;
    mcast_pct    = 20;
    len_max      = 4;
    cap_min      = 1;
    cap_max      = 3;
    out_vcs_used = 2;
    run_traffic(10);
    for (int position = 0; position < 3; position++) begin
      if (count_del_tail[position] == 0) fail("deletion: an end-marker position never seen");
    end
    if (count_seconds == 0 || count_del_heads == 0) fail("deletion: no second word granted");

    directed_owed_eep();

    for (int delay = 0; delay <= 24; delay += 6) directed_late_branch(delay);

    for (int gap = 0; gap <= 1; gap++) directed_close_after_abort(gap);
    directed_second_after_end(1'b0);
    directed_second_after_end(1'b1);
    for (int offset = -1; offset <= 1; offset++) directed_second_close_abort(offset);
    directed_eep_hold_off();

    measure_throughput(4000, used);
    if (used < 95.0) fail("throughput below 95 % of slots");

    // Closes, aborts, port loss and bank vetoes with the pipeline busy
    for (int round = 0; round < 3; round++) begin
      set_defaults("cuts");
      mcast_pct    = 30;
      del_pct      = 30;
      len_max      = 16;
      cap_min      = 1;
      cap_max      = 4;
      credit_pct   = 60;
      out_vcs_used = 3;
      disturb      = 1'b1;
      pause_odds   = 400;
      starve_odds  = 150;
      return_pct   = 2;
      veto_odds    = 20;
      drop_odds    = 1500;
      alloc_pct    = 60;
      sink_limit   = $urandom_range(20, 6);
      src_limit    = $urandom_range(20, 8);
      strike_pct   = 10;
      late_fill    = round == 1;
      run_traffic(8);
    end

    // Early requests of pending VCs: unicast streams contending for four
    // outputs, descriptors joining the window late, and cuts aimed at the
    // second-iteration grants that have an early request behind them
    set_defaults("pending");
    len_min      = 3;
    len_max      = 24;
    out_lo       = 1;
    out_hi       = 4;
    cap_min      = 3;
    cap_max      = 8;
    credit_pct   = 80;
    return_pct   = 5;
    late_fill    = 1'b1;
    strike_pct   = 25;
    run_traffic(16);
    if (count_early == 0 || count_early_next == 0 || count_early_cancel == 0 ||
        count_late_words == 0 || count_strikes[0] == 0 || count_strikes[1] == 0 ||
        count_strikes[2] == 0 || count_strikes[3] == 0 || count_strikes[4] == 0 ||
        count_strikes[5] == 0 || count_strikes[6] == 0 || count_strike_meets == 0 ||
        count_late_pairs == 0) begin
      fail($sformatf("pending: a case was never exercised: %0d %0d %0d %0d %0d, strikes %p, %0d met",
                     count_early, count_early_next, count_early_cancel, count_late_words,
                     count_late_pairs, count_strikes, count_strike_meets));
    end
    if (count_closes == 0 || count_aborts == 0 || count_drops == 0 || count_eeps == 0 ||
        count_cancelled == 0 || count_vetoed == 0 || count_returns == 0) begin
      fail($sformatf("cuts: a case was never exercised: %0d %0d %0d %0d %0d %0d %0d", count_closes,
                     count_aborts, count_drops, count_eeps, count_cancelled, count_vetoed,
                     count_returns));
    end


    $display("tb_xsch: %0d grants, %0d words, %0d second words, %0d EEPs, %0d deleted heads",
             count_grants, count_words, count_seconds, count_eeps, count_del_heads);
    $display("tb_xsch: deleted tails: %0d head and tail, %0d past byte 0, %0d at byte 0",
             count_del_tail[0], count_del_tail[1], count_del_tail[2]);
    $display("tb_xsch: %0d partial deliveries, %0d passes straight, %0d pop-only commits",
             count_partial, count_straight, count_pop_only);
    $display("tb_xsch: %0d closes (%0d of a free output VC), %0d aborts, %0d port losses",
             count_closes, count_close_free, count_aborts, count_drops);
    $display("tb_xsch: %0d cancelled reads, %0d more by a late cut or a cut of another VC",
             count_cancelled, count_port_cancel);
    $display("tb_xsch: %0d reads cancelled with no cut near them", count_stray_cancel);
    $display("tb_xsch: %0d late dones, %0d words spilled, %0d second words discarded by a close",
             count_late_done, count_spilled, count_second_drop);
    $display("tb_xsch: %0d reads under a veto, %0d credits returned, seed %0d", count_vetoed,
             count_returns, seed);
    $display("tb_xsch: %0d early grants, %0d of them after their VC's second-iteration grant, %0d cancelled",
             count_early, count_early_next, count_early_cancel);
    $display("tb_xsch: strikes: %0d closes, %0d aborts, %0d port losses, %0d port losses a cycle later; %0d late descriptors",
             count_strikes[0], count_strikes[1], count_strikes[2], count_strikes[3], count_late_words);
    $display("tb_xsch: %0d body words held back behind a body word, %0d aborts in the cycle of a done",
             count_late_pairs, count_done_aborts);
    $display("tb_xsch: strikes in iteration 2: %0d closes, %0d aborts, %0d port losses, %0d met a grant",
             count_strikes[4], count_strikes[5], count_strikes[6], count_strike_meets);
    $display("tb_xsch: one VC rates %0.3f, %0.3f, %0.3f; throughput %0.2f %%", rate_long,
             rate_same, rate_alternate, used);
    $display("tb_xsch: %0d cycles of source run checked in a stall, %0d late grants in a run",
             count_src_stalls, count_src_late);
    $display("tb_xsch: %0d void closes of an owner's word, %0d of a second word, %0d sink runs dropped after an end",
             count_void_owner, count_void_second, count_run_drops);
    if (count_src_stalls == 0) fail("no stall of an open packet was checked");
    if (count_stray_cancel > 0) begin
      fail($sformatf("%0d reads cancelled with no cut near them", count_stray_cancel));
    end

    directed_abort_after_tail();
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(64'(WATCHDOG_CYCLES) * 10);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
