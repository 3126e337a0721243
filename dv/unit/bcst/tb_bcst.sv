// ============================================================================
// tb_bcst.sv : broadcast unit test against a behavioural model
// ============================================================================

module tb_bcst;
  import grm_pkg::*;

  localparam int unsigned NP = NUM_PORTS;
  localparam int unsigned NC = NUM_BC_CHANS;
  localparam int unsigned OBUF_DEPTH = 2;
  localparam int unsigned UNIT = 64;
  localparam int unsigned MAX_CYCLES = 2_000_000;

  // ==========================================================================
  // Clock, reset and the unit
  // ==========================================================================
  logic clk = 1'b0;
  // rst_n starts high, so that the first reset is a falling edge that the
  // asynchronous resets of the unit see
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  logic         [          NP-1:1] rx_valid;
  bc_msg_t      [          NP-1:1] rx_msg;
  logic         [          NP-1:1] rx_ready;
  logic         [          NP-1:1] tx_valid;
  bc_msg_t      [          NP-1:1] tx_msg;
  logic         [          NP-1:1] tx_ready;
  logic         [          NP-1:1] port_up;

  bcast_entry_t [          NC-1:0] table_cfg;
  logic         [   BC_CHAN_W-1:0] time_chan;
  logic                            time_enable;
  logic         [  BC_QUIET_W-1:0] quiet;
  logic                            send;
  bc_msg_t                         send_msg;
  logic         [          NP-1:0] babble_clear;

  logic         [          NP-1:0] babble;
  bc_msg_t                         rx_latched;
  logic         [BC_PAYLOAD_W-1:0] time_value;
  logic                            time_strobe;
  logic                            babble_event;
  logic                            time_event;
  logic                            rx_event;
  logic         [          NP-1:0] drop_event;
  logic         [          NP-1:0] full_event;

  grm_bcst u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .codec_bcst_valid      (rx_valid),
      .codec_bcst_msg        (rx_msg),
      .bcst_codec_ready      (rx_ready),
      .bcst_codec_valid      (tx_valid),
      .bcst_codec_msg        (tx_msg),
      .codec_bcst_ready      (tx_ready),
      .port_up               (port_up),
      .cfg_bcst_table        (table_cfg),
      .cfg_bcst_time_chan    (time_chan),
      .cfg_bcst_time_enable  (time_enable),
      .cfg_bcst_quiet        (quiet),
      .cfg_bcst_send         (send),
      .cfg_bcst_send_msg     (send_msg),
      .cfg_bcst_babble_clear (babble_clear),
      .bcst_cfg_babble       (babble),
      .bcst_cfg_rx_msg       (rx_latched),
      .bcst_time_value       (time_value),
      .bcst_time_strobe      (time_strobe),
      .bcst_stat_babble_event(babble_event),
      .bcst_stat_time_event  (time_event),
      .bcst_stat_rx_event    (rx_event),
      .bcst_stat_drop_event  (drop_event),
      .bcst_stat_full_event  (full_event)
  );

  // ==========================================================================
  // Test controls
  // ==========================================================================
  longint unsigned       cycle = 0;
  bit                    quiesce = 1'b1;
  int unsigned           offer_pct = 30;
  int unsigned           ready_pct = 80;
  int unsigned           send_pct = 3;
  int unsigned           clear_pct = 1;
  int unsigned           arrival_clear_pct = 25;
  int unsigned           down_pct = 0;
  int unsigned           bad_chan_pct = 5;
  int unsigned           echo_pct = 30;
  int unsigned           stalled_port = 0;
  int unsigned           chan_span = 8;

  // Per-channel sequence of the simulated network, and recent messages kept
  // for echoes and the two-link case
  logic            [7:0] net_seq          [NC];
  bc_msg_t               recent           [ $];

  function automatic bit chance(int unsigned percent);
    return ($urandom() % 100) < percent;
  endfunction

  function automatic bc_msg_t make_msg();
    bc_fields_t  fields;
    int unsigned pick;

    fields.payload = {$urandom(), $urandom()};
    if (chance(bad_chan_pct)) begin
      fields.chan = 8'(NC + $urandom_range(0, 255 - NC));
      fields.seq  = 8'($urandom());
      return bc_msg_t'(fields);
    end
    if (recent.size() != 0 && chance(echo_pct)) begin
      return recent[$urandom_range(0, recent.size()-1)];
    end
    fields.chan = 8'($urandom_range(0, chan_span - 1));
    pick = $urandom_range(0, 9);
    if (pick < 7) begin
      net_seq[fields.chan] = net_seq[fields.chan] + 8'd1;
      fields.seq = net_seq[fields.chan];
    end else if (pick < 9) begin
      // An old sequence, up to 127 behind or far enough to count as new
      fields.seq = net_seq[fields.chan] - 8'($urandom_range(1, 127));
    end else begin
      fields.seq = 8'($urandom());
    end
    recent.push_back(bc_msg_t'(fields));
    if (recent.size() > 16) void'(recent.pop_front());
    return bc_msg_t'(fields);
  endfunction

  // ==========================================================================
  // Codec models, ports 1 and up
  // ==========================================================================
  bc_msg_t     offered_q[NP];
  int unsigned down_left[NP];

  // Directed offers, queued at a falling edge and offered ahead of random ones
  bc_msg_t     script   [NP] [$];

  always @(posedge clk) begin : codec
    cycle <= cycle + 1;
    for (int p = 1; p < NP; p++) begin
      // Transfer ends the offer
      if (rx_valid[p] && rx_ready[p]) rx_valid[p] <= 1'b0;

      // Link state
      if (down_left[p] != 0) begin
        down_left[p] <= down_left[p] - 1;
        if (down_left[p] == 1) port_up[p] <= 1'b1;
      end else if (port_up[p] && rst_n && chance(down_pct) && chance(10)) begin
        port_up[p]   <= 1'b0;
        down_left[p] <= $urandom_range(2, 40);
        if (chance(50) || quiesce) rx_valid[p] <= 1'b0;
      end

      // A new offer, held until it is taken
      if (!(rx_valid[p] && !rx_ready[p]) && script[p].size() != 0) begin
        rx_valid[p] <= 1'b1;
        rx_msg[p]   <= script[p].pop_front();
      end else if (!(rx_valid[p] && !rx_ready[p]) && !quiesce && chance(offer_pct)) begin
        rx_valid[p] <= 1'b1;
        rx_msg[p]   <= make_msg();
      end else if (quiesce && !port_up[p]) begin
        rx_valid[p] <= 1'b0;
      end

      tx_ready[p] <= (p != stalled_port) && chance(ready_pct);
    end
  end

  // Port 0 sends: the message registers change as the send pulse ends
  int unsigned send_gap = 0;

  always @(posedge clk) begin : software
    if (send) begin
      send     <= 1'b0;
      send_msg <= make_msg();
    end else if (!quiesce && rst_n && chance(send_pct)) begin
      send <= 1'b1;
    end
  end

  // BABBLE clears are driven from the falling edge, where the ports taken in
  // the cycle are known, so that a flagged port can be cleared in the arrival
  // cycle of its own message
  always @(negedge clk) begin : software_clear
    logic [NP-1:0] arriving;
    arriving = {rx_valid & rx_ready, m_send_prev};
    if (!quiesce) begin
      babble_clear <= (chance(clear_pct) ? NP'($urandom()) : '0) |
                      (chance(arrival_clear_pct) ? arriving & m_babble : '0);
    end
  end

  // ==========================================================================
  // Behavioural model
  // ==========================================================================
  // A message taken in cycle t is checked in cycle t+1, written to the
  // output buffers in cycle t+2 and seen on every output from cycle t+3. It
  // keeps the channel entry, BC_QUIET, TIME_CHAN and BABBLE flags in force in
  // cycle t. A clear completing in t is not yet in force, and a flag set by
  // the detection of the message checked in t already is.
  typedef struct {
    bit                      valid;
    int                      port;
    bc_msg_t                 msg;
    bcast_entry_t            entry;
    bit [BC_QUIET_W-1:0]     quiet;
    bit                      time_msg;
    bit [NP-1:0]             babble;
    bit                      cleared;
    bit                      in_traffic;
  } arrival_t;

  typedef struct {
    bit          valid;
    bc_msg_t     msg;
    bit [NP-1:0] dest;
    bit          time_msg;
  } delivery_t;

  bit                   m_known        [NC];
  bit          [   7:0] m_seq          [NC];
  longint               m_accept_at    [NC];
  bit          [NP-1:0] m_babble;
  bc_msg_t              m_obuf         [NP] [$];
  bc_msg_t              m_rx;
  bit          [  63:0] m_time;
  arrival_t             m_arrival;
  delivery_t            m_delivery;
  bit                   m_send_prev;

  bit                   e_babble_event;
  bit                   e_time_strobe;
  bit                   e_rx_event;
  bit          [NP-1:0] e_drop;
  bit          [NP-1:0] e_full;

  int unsigned          n_taken;
  int unsigned          n_accepted;
  int unsigned          n_repeat;
  int unsigned          n_babble;
  int unsigned          n_rule_drop;
  int unsigned          n_full_drop;
  int unsigned          n_time;
  int unsigned          n_rx;
  int unsigned          n_sent;
  int unsigned          n_port0;
  int unsigned          n_forget;
  int unsigned          n_changed;
  int unsigned          n_clear_on_arrival;

  // Takes and clears by cycle while a directed case logs them
  bit                   log_on;
  longint               take_at        [NP] [$];
  longint               clear_at       [NP] [$];

  function automatic void model_reset();
    for (int c = 0; c < NC; c++) begin
      m_known[c]     = 1'b0;
      m_seq[c]       = '0;
      m_accept_at[c] = -1;
    end
    m_babble = '0;
    for (int p = 0; p < NP; p++) m_obuf[p].delete();
    m_rx           = '0;
    m_time         = '0;
    m_arrival      = '{valid: 1'b0, port: 0, msg: '0, entry: '0, quiet: '0, time_msg: 1'b0,
                       babble: '0, cleared: 1'b0, in_traffic: 1'b0};
    m_delivery     = '{valid: 1'b0, msg: '0, dest: '0, time_msg: 1'b0};
    m_send_prev    = 1'b0;
    e_babble_event = 1'b0;
    e_time_strobe  = 1'b0;
    e_rx_event     = 1'b0;
    e_drop         = '0;
    e_full         = '0;
  endfunction

  function automatic void fail(string what);
    $fatal(1, "cycle %0d: %s", cycle, what);
  endfunction

  // Outputs of the cycle that ends at this edge
  function automatic void check_outputs();
    for (int p = 1; p < NP; p++) begin
      bit exp_valid;
      exp_valid = port_up[p] && m_obuf[p].size() != 0;
      if (rx_ready[p] && !port_up[p]) fail($sformatf("port %0d ready while down", p));
      if (tx_valid[p] !== exp_valid) begin
        fail($sformatf("port %0d bc_tx_valid %b, expected %b", p, tx_valid[p], exp_valid));
      end
      if (exp_valid && tx_msg[p] !== m_obuf[p][0]) begin
        fail($sformatf("port %0d sends %h, expected %h", p, tx_msg[p], m_obuf[p][0]));
      end
    end
    if (babble !== m_babble) fail($sformatf("BABBLE %b, expected %b", babble, m_babble));
    if (time_value !== m_time) fail($sformatf("time %h, expected %h", time_value, m_time));
    if (time_strobe !== e_time_strobe || time_event !== e_time_strobe) begin
      fail($sformatf("time strobe %b event %b, expected %b", time_strobe, time_event, e_time_strobe
           ));
    end
    if (rx_latched !== m_rx) fail($sformatf("BC_RX %h, expected %h", rx_latched, m_rx));
    if (rx_event !== e_rx_event) fail($sformatf("rx event %b, expected %b", rx_event, e_rx_event));
    if (babble_event !== e_babble_event) begin
      fail($sformatf("babble event %b, expected %b", babble_event, e_babble_event));
    end
    if (drop_event !== e_drop) fail($sformatf("drop events %b, expected %b", drop_event, e_drop));
    if (full_event !== e_full) fail($sformatf("full events %b, expected %b", full_event, e_full));
  endfunction

  function automatic void model_step();
    bit        [NP-1:0] babble_set;
    bit        [NP-1:0] babble_before;
    arrival_t           arrival;
    delivery_t          delivery;
    int                 takes;

    e_babble_event = 1'b0;
    e_time_strobe  = 1'b0;
    e_rx_event     = 1'b0;
    e_drop         = '0;
    e_full         = '0;

    // Transfers out, then buffers of ports that are down are emptied
    for (int p = 1; p < NP; p++) begin
      if (tx_valid[p] && tx_ready[p]) begin
        void'(m_obuf[p].pop_front());
        n_sent++;
      end
      if (!port_up[p]) m_obuf[p].delete();
    end

    // Buffer writes of the message checked in the cycle before
    if (m_delivery.valid) begin
      if (m_delivery.dest[0]) begin
        m_rx       = m_delivery.msg;
        e_rx_event = 1'b1;
        n_rx++;
      end
      for (int p = 1; p < NP; p++) begin
        if (m_delivery.dest[p] && port_up[p]) begin
          if (m_obuf[p].size() < OBUF_DEPTH) begin
            m_obuf[p].push_back(m_delivery.msg);
          end else begin
            e_full[p] = 1'b1;
            n_full_drop++;
          end
        end
      end
      if (m_delivery.time_msg) begin
        m_time        = m_delivery.msg[79:16];
        e_time_strobe = 1'b1;
        n_time++;
      end
    end

    // Forwarding rule for the message taken in the cycle before
    babble_set = '0;
    delivery   = '{valid: 1'b0, msg: '0, dest: '0, time_msg: 1'b0};
    if (m_arrival.valid) begin
      bc_fields_t         fields;
      bcast_entry_t       entry;
      int                 src;
      int                 chan;
      longint             arrived;
      longint             since;
      bit                 known;
      bit           [7:0] behind;

      fields  = bc_fields_t'(m_arrival.msg);
      src     = m_arrival.port;
      chan    = int'(fields.chan);
      arrived = longint'(cycle) - 1;
      entry   = m_arrival.entry;
      if (chan < NC && (table_cfg[chan] != entry || quiet != m_arrival.quiet)) n_changed++;

      if (m_arrival.cleared && m_arrival.in_traffic) n_clear_on_arrival++;

      if (chan >= NC || !entry.enable || !entry.port_mask[src] || m_arrival.babble[src]) begin
        e_drop[src] = 1'b1;
        n_rule_drop++;
      end else begin
        // The sequence is forgotten once BC_QUIET units have passed without
        // an accept, judged with the BC_QUIET value of the arrival cycle
        since  = m_accept_at[chan] < 0 ? longint'(1) << 40 : arrived - m_accept_at[chan];
        known  = m_known[chan] &&
                 !(m_arrival.quiet != 0 && since >= longint'(m_arrival.quiet) * UNIT);
        if (m_known[chan] && !known) n_forget++;
        behind = m_seq[chan] - fields.seq;
        if (known && behind < 8'd128) begin
          n_repeat++;
        end else if (since < longint'(entry.rate) * UNIT) begin
          babble_set[src] = 1'b1;
          e_babble_event  = 1'b1;
          e_drop[src]     = 1'b1;
          n_babble++;
        end else begin
          m_known[chan]     = 1'b1;
          m_seq[chan]       = fields.seq;
          m_accept_at[chan] = arrived;
          delivery.valid    = 1'b1;
          delivery.msg      = m_arrival.msg;
          delivery.dest     = entry.port_mask & ~(NP'(1) << src);
          delivery.time_msg = m_arrival.time_msg;
          n_accepted++;
        end
      end
    end
    babble_before = m_babble;
    m_babble      = (m_babble & ~babble_clear) | babble_set;

    // Messages taken in this cycle, at most one
    arrival = '{valid: 1'b0, port: 0, msg: '0, entry: '0, quiet: '0, time_msg: 1'b0,
                babble: '0, cleared: 1'b0, in_traffic: 1'b0};
    takes   = 0;
    if (m_send_prev) begin
      arrival.valid = 1'b1;
      arrival.port  = 0;
      arrival.msg   = send_msg;
      takes++;
      n_port0++;
    end
    for (int p = 1; p < NP; p++) begin
      if (rx_valid[p] && rx_ready[p]) begin
        arrival.valid = 1'b1;
        arrival.port  = p;
        arrival.msg   = rx_msg[p];
        takes++;
      end
    end
    if (arrival.valid) begin
      bc_fields_t fields;
      fields             = bc_fields_t'(arrival.msg);
      arrival.entry      = int'(fields.chan) < NC ? table_cfg[fields.chan] : '0;
      arrival.quiet      = quiet;
      arrival.time_msg   = time_enable && int'(fields.chan) == int'(time_chan);
      arrival.babble     = babble_before | babble_set;
      arrival.cleared    = babble_before[arrival.port] && babble_clear[arrival.port];
      arrival.in_traffic = !quiesce;
    end
    if (takes > 1) fail($sformatf("%0d messages taken in one cycle", takes));
    n_taken += takes;

    if (log_on) begin
      if (arrival.valid) take_at[arrival.port].push_back(longint'(cycle));
      for (int p = 0; p < NP; p++) begin
        if (babble_clear[p]) clear_at[p].push_back(longint'(cycle));
      end
    end

    m_arrival   = arrival;
    m_delivery  = delivery;
    m_send_prev = send;
  endfunction

  always @(posedge clk) begin : model
    if (!rst_n) begin
      model_reset();
      if (rx_ready != '0 || tx_valid != '0) fail("handshake driven in reset");
    end else begin
      check_outputs();
      model_step();
    end
  end

  // ==========================================================================
  // Phases
  // ==========================================================================
  task automatic wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Stop new traffic and wait until no message is offered or in flight, so
  // that configuration changes never meet a message in the pipeline
  task automatic settle();
    int unsigned waited = 0;
    quiesce = 1'b1;
    babble_clear <= '0;
    forever begin
      @(posedge clk);
      if (rx_valid == '0 && !send && !m_send_prev) break;
      if (++waited > 2000) fail("offers not taken while settling");
    end
    wait_cycles(4);
  endtask

  task automatic run(int unsigned cycles);
    quiesce = 1'b0;
    wait_cycles(cycles);
  endtask

  function automatic bcast_entry_t random_entry(int unsigned max_rate);
    bcast_entry_t entry;
    entry.enable    = chance(85);
    entry.port_mask = NP'($urandom()) | NP'($urandom());
    entry.rate      = BC_RATE_W'($urandom_range(0, max_rate));
    return entry;
  endfunction

  task automatic clear_flags(logic [NP-1:0] mask);
    babble_clear <= mask;
    @(posedge clk);
    babble_clear <= '0;
  endtask

  task automatic configure(int unsigned max_rate, int unsigned min_quiet, int unsigned max_quiet);
    for (int c = 0; c < NC; c++) table_cfg[c] <= random_entry(max_rate);
    time_chan   <= BC_CHAN_W'($urandom_range(0, chan_span - 1));
    time_enable <= chance(80);
    quiet       <= BC_QUIET_W'($urandom_range(min_quiet, max_quiet));
    @(posedge clk);
  endtask

  // Two links deliver every message in quick succession, and late echoes
  // follow: the copies are repeats and never mark a port as babbling
  task automatic two_links();
    bc_fields_t fields;
    settle();
    for (int c = 0; c < NC; c++) begin
      table_cfg[c] <= '{rate: 8'd2, port_mask: '1, enable: 1'b1};
    end
    quiet <= '0;
    clear_flags('1);
    for (int n = 0; n < 12; n++) begin
      fields.chan     = 8'(16 + n % 3);
      net_seq[16+n%3] = net_seq[16+n%3] + 8'd1;
      fields.seq      = net_seq[16+n%3];
      fields.payload  = {$urandom(), $urandom()};
      rx_valid[1] <= 1'b1;
      rx_msg[1]   <= bc_msg_t'(fields);
      rx_valid[2] <= 1'b1;
      rx_msg[2]   <= bc_msg_t'(fields);
      do @(posedge clk); while (rx_valid[1] || rx_valid[2]);
      // Late echo, 1 to 127 behind
      fields.seq = fields.seq - 8'($urandom_range(1, 127));
      rx_valid[3] <= 1'b1;
      rx_msg[3]   <= bc_msg_t'(fields);
      do @(posedge clk); while (rx_valid[3]);
      wait_cycles(2 * UNIT + 8);
    end
    wait_cycles(4);
    if (babble != '0) fail($sformatf("two-link copies flagged ports %b as babbling", babble));
  endtask

  // A babbling source is flagged, its messages dropped until the flag is
  // cleared, and a clear in the cycle of a new detection leaves the flag set
  task automatic babbler();
    bc_fields_t fields;
    settle();
    table_cfg[20] <= '{rate: 8'd4, port_mask: '1, enable: 1'b1};
    clear_flags('1);
    for (int n = 0; n < 6; n++) begin
      fields.chan    = 8'd20;
      net_seq[20]    = net_seq[20] + 8'd1;
      fields.seq     = net_seq[20];
      fields.payload = {$urandom(), $urandom()};
      rx_valid[4] <= 1'b1;
      rx_msg[4]   <= bc_msg_t'(fields);
      do @(posedge clk); while (rx_valid[4]);
      wait_cycles(3);
    end
    if (!babble[4]) fail("port 4 sending every few cycles is not flagged as babbling");
    for (int n = 0; n < 20; n++) begin
      clear_flags(NP'(1) << 4);
      net_seq[20] = net_seq[20] + 8'd1;
      fields.seq  = net_seq[20];
      rx_valid[4] <= 1'b1;
      rx_msg[4]   <= bc_msg_t'(fields);
      do @(posedge clk); while (!(rx_valid[4] && rx_ready[4]));

      // Clear in the cycle the message is checked, which must leave the flag
      // of its detection set
      clear_flags(NP'(1) << 4);
      wait_cycles($urandom_range(1, 3));
    end
  endtask

  // A message found babbling in cycle t+1 sets its flag, which reads 1 from
  // cycle t+2. A clear in t+1 meets the detection and leaves the flag set,
  // and a clear in t+2 takes it.
  task automatic offer_on(int unsigned port, int unsigned chan);
    bc_fields_t fields;
    fields.chan      = 8'(chan);
    net_seq[chan]    = net_seq[chan] + 8'd1;
    fields.seq       = net_seq[chan];
    fields.payload   = {$urandom(), $urandom()};
    rx_valid[port] <= 1'b1;
    rx_msg[port]   <= bc_msg_t'(fields);
    do @(posedge clk); while (!(rx_valid[port] && rx_ready[port]));
  endtask

  task automatic clear_race();
    settle();
    table_cfg[21] <= '{rate: 8'd4, port_mask: '1, enable: 1'b1};
    clear_flags('1);
    wait_cycles(2);

    offer_on(3, 21);
    wait_cycles(10);
    offer_on(5, 21);
    clear_flags('1);
    @(negedge clk);
    if (babble !== NP'(1) << 5) begin
      fail($sformatf("clear meeting a detection left BABBLE %b, expected port 5", babble));
    end

    clear_flags('1);
    wait_cycles(10);
    offer_on(6, 21);
    @(posedge clk);
    clear_flags(NP'(1) << 6);
    @(negedge clk);
    if (babble !== '0) begin
      fail($sformatf("clear a cycle after a detection left BABBLE %b, expected 0", babble));
    end
  endtask

  // ==========================================================================
  // BABBLE clears around a message's arrival
  // ==========================================================================
  localparam int unsigned BABBLE_CHAN = 22;
  localparam int unsigned CASE_CHAN = 23;
  localparam int unsigned BABBLE_RATE = 2;

  // Pin outputs seen while a directed case watches, independent of the model
  bit          watching;
  int unsigned seen_drop[NP];
  int unsigned seen_babble;
  bc_msg_t     seen_rx  [$];
  bc_msg_t     seen_tx  [$];

  always @(negedge clk) begin : outcome_monitor
    if (watching) begin
      for (int p = 0; p < NP; p++) seen_drop[p] += int'(drop_event[p]);
      seen_babble += int'(babble_event);
      if (rx_event) seen_rx.push_back(rx_latched);
      if (tx_valid[1] && tx_ready[1]) seen_tx.push_back(tx_msg[1]);
    end
  end

  function automatic bc_msg_t next_msg(int unsigned chan);
    bc_fields_t fields;
    net_seq[chan]  = net_seq[chan] + 8'd1;
    fields.chan    = 8'(chan);
    fields.seq     = net_seq[chan];
    fields.payload = {$urandom(), $urandom()};
    return bc_msg_t'(fields);
  endfunction

  function automatic string phase_name(int phase);
    return phase < 0 ? "t-1" : phase > 0 ? "t+1" : "t";
  endfunction

  function automatic bit delivered(bc_msg_t msg, const ref bc_msg_t seen[$]);
    foreach (seen[i]) if (seen[i] == msg) return 1'b1;
    return 1'b0;
  endfunction

  task automatic start_watch();
    watching = 1'b1;
    seen_babble = 0;
    seen_rx.delete();
    seen_tx.delete();
    for (int p = 0; p < NP; p++) seen_drop[p] = 0;
    log_on = 1'b1;
    for (int p = 0; p < NP; p++) begin
      take_at[p].delete();
      clear_at[p].delete();
    end
  endtask

  task automatic stop_watch();
    wait_cycles(20);
    @(negedge clk);
    watching = 1'b0;
    log_on   = 1'b0;
  endtask

  task automatic take_one(int unsigned port, bc_msg_t msg);
    @(negedge clk);
    script[port].push_back(msg);
    do @(negedge clk); while (!(rx_valid[port] && rx_ready[port]));
  endtask

  // An accept on the babble channel, then a message too soon after it
  task automatic set_babble(int unsigned port);
    wait_cycles(BABBLE_RATE * UNIT + 8);
    take_one(port, next_msg(BABBLE_CHAN));
    wait_cycles(4);
    take_one(port, next_msg(BABBLE_CHAN));
    wait_cycles(6);
    if (!babble[port]) fail($sformatf("port %0d not flagged by its babbling message", port));
  endtask

  task automatic directed_setup();
    settle();
    wait (port_up == '1);
    table_cfg[BABBLE_CHAN] <= '{rate: BC_RATE_W'(BABBLE_RATE), port_mask: '1, enable: 1'b1};
    table_cfg[CASE_CHAN]   <= '{rate: 8'd0, port_mask: '1, enable: 1'b1};
    quiet <= '0;
    clear_flags('1);
    wait_cycles(2);
  endtask

  // BABBLE[2] is set, then cleared by a write in cycle t while a new message
  // from port 2 is taken in t-1, t or t+1. The first two see the flag set and
  // are dropped at step 1, the last is accepted.
  task automatic clear_on_arrival();
    localparam int unsigned PORT = 2;
    directed_setup();
    for (int phase = -1; phase <= 1; phase++) begin
      bc_msg_t msg;
      set_babble(PORT);
      msg = next_msg(CASE_CHAN);
      start_watch();

      // Queued at the first falling edge, the message is offered in the next
      // cycle and taken in the one after. The clear is driven 2 - phase
      // cycles after the first edge.
      for (int j = 0; j < 4; j++) begin
        @(negedge clk);
        if (j == 0) script[PORT].push_back(msg);
        babble_clear <= (j == 2 - phase) ? NP'(1) << PORT : '0;
      end
      @(negedge clk);
      babble_clear <= '0;
      stop_watch();

      if (take_at[PORT].size() != 1 || clear_at[PORT].size() != 1 ||
          take_at[PORT][0] - clear_at[PORT][0] != longint'(phase)) begin
        fail($sformatf("message taken in %s: takes %p, clears %p", phase_name(phase),
                       take_at[PORT], clear_at[PORT]));
      end
      if (phase < 1) begin
        if (seen_drop[PORT] != 1 || seen_babble != 0 || delivered(msg, seen_rx) ||
            delivered(msg, seen_tx)) begin
          fail($sformatf({"message taken in %s: %0d drops, %0d babble events, forwarded %b, ",
                          "expected one drop at step 1"}, phase_name(phase), seen_drop[PORT],
                         seen_babble, delivered(msg, seen_rx) || delivered(msg, seen_tx)));
        end
      end else begin
        if (seen_drop[PORT] != 0 || !delivered(msg, seen_rx) || !delivered(msg, seen_tx)) begin
          fail($sformatf({"message taken in %s: %0d drops, BC_RX %b, port 1 %b, expected ",
                          "the message accepted"}, phase_name(phase), seen_drop[PORT],
                         delivered(msg, seen_rx), delivered(msg, seen_tx)));
        end
      end
      if (babble !== '0) begin
        fail($sformatf("message taken in %s left BABBLE %b", phase_name(phase), babble));
      end
    end
  endtask

  // Port 2 babbles in the message taken in t-1 and BABBLE[5] is already set.
  // A clear of both in t meets the detection of port 2, so its flag stays
  // set and its next message, taken in t+1, is dropped. The message of port
  // 5 taken in t is dropped as the flags stood on its arrival.
  task automatic set_before_clear();
    localparam int unsigned PORT = 2;
    localparam int unsigned OTHER = 5;
    bc_msg_t babbling;
    bc_msg_t after;
    bc_msg_t other;
    directed_setup();
    set_babble(OTHER);
    babbling = next_msg(BABBLE_CHAN);
    after    = next_msg(CASE_CHAN);
    other    = next_msg(CASE_CHAN);
    start_watch();

    // Port 2 is taken two and four cycles after the first falling edge, and
    // port 5, queued a cycle later, in between. The clear lands in the
    // cycle of port 5.
    for (int j = 0; j < 5; j++) begin
      @(negedge clk);
      if (j == 0) begin
        script[PORT].push_back(babbling);
        script[PORT].push_back(after);
      end
      if (j == 1) script[OTHER].push_back(other);
      babble_clear <= (j == 3) ? (NP'(1) << PORT) | (NP'(1) << OTHER) : '0;
    end
    @(negedge clk);
    babble_clear <= '0;
    stop_watch();

    if (take_at[PORT].size() != 2 || take_at[OTHER].size() != 1 ||
        clear_at[PORT].size() != 1 || clear_at[OTHER] != clear_at[PORT] ||
        take_at[PORT][0] != clear_at[PORT][0] - 1 || take_at[OTHER][0] != clear_at[PORT][0] ||
        take_at[PORT][1] != clear_at[PORT][0] + 1) begin
      fail($sformatf("set before clear: takes %p and %p, clears %p", take_at[PORT],
                     take_at[OTHER], clear_at[PORT]));
    end
    if (seen_babble != 1 || seen_drop[PORT] != 2 || seen_drop[OTHER] != 1 ||
        delivered(after, seen_rx) || delivered(other, seen_rx) ||
        delivered(after, seen_tx) || delivered(other, seen_tx)) begin
      fail($sformatf({"set before clear: %0d babble events, drops %0d on port %0d and %0d on ",
                      "port %0d, expected 1, 2 and 1 and nothing forwarded"}, seen_babble,
                     seen_drop[PORT], PORT, seen_drop[OTHER], OTHER));
    end
    if (babble !== NP'(1) << PORT) begin
      fail($sformatf("set before clear left BABBLE %b, expected port %0d", babble, PORT));
    end
  endtask

  // A stalled codec fills its buffer and loses messages, the others do not
  task automatic stalled_codec();
    settle();
    for (int c = 0; c < NC; c++) table_cfg[c] <= '{rate: 8'd0, port_mask: '1, enable: 1'b1};
    quiet <= '0;
    stalled_port = 6;
    echo_pct     = 0;
    offer_pct    = 40;
    ready_pct    = 100;
    down_pct     = 0;
    clear_flags('1);
    run(3000);
    settle();
    echo_pct     = 30;
    stalled_port = 0;
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    int unsigned seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_bcst: seed %0d", seed);

    rst_n        = 1'b0;
    rx_valid     = '0;
    rx_msg       = '0;
    tx_ready     = '0;
    port_up      = '1;
    table_cfg    = '0;
    time_chan    = '0;
    time_enable  = 1'b0;
    quiet        = '0;
    send         = 1'b0;
    send_msg     = '0;
    babble_clear = '0;
    for (int c = 0; c < NC; c++) net_seq[c] = 8'($urandom());
    for (int p = 0; p < NP; p++) down_left[p] = 0;

    // Reset falls after time 0, so that every asynchronous reset sees an edge
    // whatever the initial values
    #1 rst_n = 1'b0;
    wait_cycles(3);
    rst_n <= 1'b1;
    wait_cycles(2);

    clear_on_arrival();
    set_before_clear();

    // Forwarding, repeats and full buffers with no rate limit
    configure(0, 0, 0);
    run(4000);

    // Rate limits, babbling and clears
    settle();
    configure(3, 0, 0);
    clear_pct = 3;
    run(6000);

    // Sequence memory that runs out, port down events and slow codecs
    settle();
    configure(2, 1, 3);
    down_pct  = 10;
    ready_pct = 30;
    run(8000);
    down_pct  = 0;
    ready_pct = 80;

    // Configuration changes while messages are in flight
    settle();
    configure(2, 1, 3);
    for (int k = 0; k < 40; k++) begin
      run($urandom_range(20, 200));
      configure(2, 1, 3);
    end

    two_links();
    babbler();
    clear_race();
    stalled_codec();

    // Reset in mid-traffic, then traffic in the first cycle after it
    configure(1, 0, 2);
    run(1500);
    rst_n <= 1'b0;
    wait_cycles($urandom_range(1, 4));
    rst_n <= 1'b1;
    quiesce = 1'b1;
    for (int c = 0; c < NC; c++) net_seq[c] = 8'($urandom());
    recent.delete();
    settle();
    configure(1, 0, 2);
    run(4000);

    // Drain
    settle();
    ready_pct = 100;
    wait_cycles(50);
    for (int p = 1; p < NP; p++) begin
      if (m_obuf[p].size() != 0 || tx_valid[p]) fail($sformatf("port %0d did not drain", p));
    end

    $display("tb_bcst: %0d cycles, %0d taken (%0d from port 0)", cycle, n_taken, n_port0);
    $display("tb_bcst: %0d accepted, %0d repeats, %0d babbling", n_accepted, n_repeat, n_babble);
    $display("tb_bcst: %0d dropped by rule, %0d for a full buffer, %0d sent, %0d to port 0",
             n_rule_drop, n_full_drop, n_sent, n_rx);
    $display("tb_bcst: %0d time messages, %0d sequences forgotten", n_time, n_forget);
    $display("tb_bcst: %0d messages checked after their settings changed", n_changed);
    $display("tb_bcst: %0d random messages whose BABBLE flag was cleared on arrival",
             n_clear_on_arrival);
    if (n_accepted == 0 || n_repeat == 0 || n_babble == 0 || n_rule_drop == 0 ||
        n_full_drop == 0 || n_time == 0 || n_rx == 0 || n_port0 == 0 || n_forget == 0 ||
        n_changed == 0 || n_clear_on_arrival == 0) begin
      fail("a checked case never occurred");
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    wait (cycle > MAX_CYCLES);
    fail("watchdog");
  end

endmodule
