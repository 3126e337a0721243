// ============================================================================
// grm_codec_bfm.sv : codec model for one link port
// ============================================================================

module grm_codec_bfm
  import grm_pkg::*;
  import grm_tb_pkg::*;
#(
  parameter int unsigned PORT = 1
) (
  input  logic               clk,
  input  logic               rst_n,
  output logic               rx_valid,
  output logic [VC_W-1:0]    rx_vc,
  output logic [DATA_W-1:0]  rx_data,
  output logic [BYTES_W-1:0] rx_flag,
  input  logic [NUM_VCS-1:0] rx_credit,
  input  logic               tx_valid,
  input  logic [VC_W-1:0]    tx_vc,
  input  logic [DATA_W-1:0]  tx_data,
  input  logic [BYTES_W-1:0] tx_flag,
  output logic [NUM_VCS-1:0] tx_credit,
  output logic               link_up,
  input  logic               port_ready
);

  grm_port_ctl   ctl;
  grm_scoreboard sb;
  grm_source     src;

  // ==========================================================================
  // State
  // ==========================================================================
  // transmit side
  int unsigned   held        [NUM_VCS];
  grm_packet     current     [NUM_VCS];
  int unsigned   word_index  [NUM_VCS];
  int unsigned   last_vc;
  int unsigned   pace_budget;
  bit            source_was_running;

  // a VC holds a word that can be sent, read by the performance monitor
  bit            waiting     [NUM_VCS];

  // receive side, where owed goes negative when the depth shrinks while
  // credits are out
  int unsigned   given       [NUM_VCS];
  int unsigned   occupied    [NUM_VCS];
  int            owed        [NUM_VCS];
  int unsigned   applied     [NUM_VCS];
  grm_packet     assembly    [NUM_VCS];
  bit            end_void    [NUM_VCS];

  bit            was_up;
  int unsigned   down_cycles;
  bit            rx_trace;
  bit            send_trace;

  // word on the receive pins in the cycle under way, given to the model
  // only once the cycle has ended with the port up
  bit            sent_valid;
  bit            sent_overrun;
  int unsigned   sent_vc;
  word_t         sent_word;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // Bytes 1 to 3 carry the tag of a generated packet, as the scoreboard reads it
  function automatic string send_tag(grm_packet pkt);
    if (pkt.bytes.size() < 4) return "no tag";
    return $sformatf("tag %0d", {8'd0, pkt.bytes[3], pkt.bytes[2], pkt.bytes[1]});
  endfunction

  function automatic bit is_last(grm_packet pkt, int unsigned index);
    return index + 1 == pkt.words.size();
  endfunction

  // Link or port gone: both sides forget their credits, and a packet cut in
  // the middle is not resumed.
  function automatic void link_lost();
    int unsigned partial;
    partial = 0;
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      if (current[v] != null) begin
        ctl.packets_aborted++;
        current[v] = null;
      end
      held[v]     = 0;
      given[v]    = 0;
      occupied[v] = 0;
      owed[v]     = int'(ctl.depth[v]);
      applied[v]  = ctl.depth[v];
      if (assembly[v] != null) begin
        partial++;
        if (ctl.report_lost && assembly[v].bytes.size() <= MAX_BYTES) begin
          byte_buf_t part;
          foreach (assembly[v].bytes[i]) part[i] = assembly[v].bytes[i];
          if (model_output_lost(PORT, int'(v), part, assembly[v].bytes.size(),
                                int'(end_void[v])) == 0)
            sb.error($sformatf("port %0d VC %0d: part of a packet lost with the link matches no packet owed",
                               PORT, v));
        end
      end
      assembly[v] = null;
      end_void[v] = 1'b0;
    end
    ctl.partial_discarded += longint'(partial);
    pace_budget = 0;
  endfunction

  // ==========================================================================
  // Receive
  // ==========================================================================
  function automatic void receive_word(int unsigned vc, word_t word);
    int marker_pos;
    bit bad;
    marker_pos = -1;
    bad = 1'b0;

    if (given[vc] == 0) begin
      sb.error($sformatf("port %0d VC %0d: word without credit (credit overrun)", PORT, vc));
      return;
    end
    given[vc]--;
    occupied[vc]++;
    ctl.words_received++;
    ctl.words_on_vc[vc]++;
    src.word_received(vc, tb_cycle);

    // shape of the word
    for (int unsigned k = 0; k < BYTES_W; k++) begin
      if (marker_pos < 0) begin
        if (word.flag[k]) begin
          if (word.data[8*k+:8] != CTRL_EOP && word.data[8*k+:8] != CTRL_EEP) bad = 1'b1;
          marker_pos = k;
        end
      end else if (!word.flag[k] || word.data[8*k+:8] != CTRL_FILL) begin
        bad = 1'b1;
      end
    end
    if (bad) begin
      sb.error($sformatf("port %0d VC %0d: malformed word flag=%02h data=%016h", PORT, vc,
                         word.flag, word.data));
      return;
    end

    if (assembly[vc] == null) begin
      assembly[vc] = new();
      assembly[vc].port = PORT;
      assembly[vc].vc = vc;
      assembly[vc].first_cycle = longint'(tb_cycle) - 1;
    end
    for (int k = 0; k < BYTES_W && (marker_pos < 0 || k < marker_pos); k++)
      assembly[vc].bytes.push_back(word.data[8*k+:8]);

    if (marker_pos >= 0) begin
      grm_packet pkt;
      pkt = assembly[vc];
      assembly[vc] = null;
      pkt.end_marker = word.data[8*marker_pos+:8];
      pkt.last_cycle = longint'(tb_cycle) - 1;
      ctl.packets_received++;
      ctl.last_received = pkt;
      if (rx_trace)
        $display("RX <%0d,%0d> cycles %0d to %0d: %0d bytes + %s", PORT, vc, pkt.first_cycle,
                 pkt.last_cycle, pkt.bytes.size(), pkt.end_marker == CTRL_EEP ? "EEP" : "EOP");
      if (ctl.log_rx) ctl.rx_log.push_back(pkt);
      sb.check_packet(PORT, vc, pkt);
    end
  endfunction

  // ==========================================================================
  // Main loop
  // ==========================================================================
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed * 131 + PORT);
    rx_trace = $test$plusargs("rx_trace");
    send_trace = $test$plusargs("send_trace");

    ctl = port_ctl(PORT);
    sb  = scoreboard();
    src = port_source(PORT);
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      current[v]  = null;
      assembly[v] = null;
      end_void[v] = 1'b0;
    end
    link_lost();
    last_vc      = 0;
    source_was_running = 1'b0;
    was_up       = 1'b0;
    down_cycles  = 0;
    sent_valid   = 1'b0;
    sent_overrun = 1'b0;
    rx_valid     = 1'b0;
    rx_vc        = '0;
    rx_data      = '0;
    rx_flag      = '0;
    tx_credit    = '0;
    link_up      = 1'b0;

    forever begin
      @(posedge clk);
      step();
    end
  end

  task automatic step();
    bit up;
    bit up_next;
    int chosen;

    // the cycle just ended
    up = (link_up === 1'b1) && (port_ready === 1'b1);

    // a word sent in a cycle with the port down is void
    if (sent_valid) begin
      if (!up) ctl.words_void++;
      else if (sent_overrun)
        model_input_credit_error(PORT, sent_vc, sent_word.data, int'(sent_word.flag));
      else model_input_word(PORT, sent_vc, sent_word.data, int'(sent_word.flag));
      sent_valid = 1'b0;
    end

    // The router keeps tx_valid low in every cycle port_ready is low. It
    // samples link_up at the clock edge, so a word already on the pins in
    // the first cycle link_up is low is void here and is not an error.
    if (tx_valid === 1'b1) begin
      if (rst_n !== 1'b1) sb.error($sformatf("port %0d: tx_valid in reset", PORT));
      else if (port_ready !== 1'b1)
        sb.error($sformatf("port %0d: tx_valid with port_ready low (link_up %b, cycle %0d of the port down)",
                           PORT, link_up, down_cycles + 1));
      else if (!up && !was_up)
        sb.error($sformatf("port %0d: tx_valid with link_up low past its first cycle (cycle %0d of the port down)",
                           PORT, down_cycles + 1));
      else if (!up) begin
        ctl.words_ignored++;
        if (given[tx_vc] == 0)
          sb.error($sformatf("port %0d VC %0d: word without credit in the cycle link_up fell",
                             PORT, tx_vc));
        for (int k = 0; k < BYTES_W; k++)
          if (tx_flag[k]) begin
            model_void_tail(PORT, int'(tx_vc), int'(tx_data[8*k+:8]));
            end_void[tx_vc] = 1'b1;
            if (rx_trace)
              $display("RX <%0d,%0d> cycle %0d: end word void, link_up fell", PORT, tx_vc,
                       longint'(tb_cycle) - 1);
            break;
          end
      end
      else receive_word(int'(tx_vc), {tx_flag, tx_data});
    end
    down_cycles = up ? 0 : down_cycles + 1;

    if (!up) begin
      if (was_up) begin
        link_lost();
        model_input_port_down(PORT);
        if (ctl.loosen_on_down) model_loosen_output(PORT);
        else model_flush_output(PORT);
      end
    end else begin
      for (int unsigned v = 0; v < NUM_VCS; v++) if (rx_credit[v]) held[v]++;
    end
    was_up = up;

    if (ctl.link_req != link_up) model_set_link(PORT, int'(ctl.link_req));
    link_up <= ctl.link_req;
    up_next = up && ctl.link_req;

    // codec buffer drain and depth changes
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      if (applied[v] != ctl.depth[v]) begin
        owed[v] += int'(ctl.depth[v]) - int'(applied[v]);
        applied[v] = ctl.depth[v];
      end
      if (occupied[v] > 0 && $urandom_range(99) < ctl.drain_pct) begin
        occupied[v]--;
        owed[v]++;
      end
    end

    // credits back to the switch
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      bit pulse;
      pulse = up_next && owed[v] > 0 && !ctl.starve[v] &&
              !(ctl.withhold_pct != 0 && $urandom_range(99) < ctl.withhold_pct);
      if (pulse) begin
        owed[v]--;
        given[v]++;
      end
      tx_credit[v] <= pulse;
    end

    // open-loop arrivals, and the VC turn from VC 0 at each start so that
    // a replay sends in the same order
    if (src.running && !source_was_running) last_vc = NUM_VCS - 1;
    source_was_running = src.running;
    src.step(ctl, tb_cycle);

    // one word into the switch, VCs taken in turn
    if (pace_budget < PACE_CAP) pace_budget += PACE_PER_CYCLE;
    chosen = -1;
    if (up_next) begin
      for (int unsigned i = 1; i <= NUM_VCS; i++) begin
        int unsigned v;
        v = (last_vc + i) % NUM_VCS;
        if (current[v] == null && ctl.queue[v].size() != 0 && held[v] != 0) begin
          current[v]    = ctl.queue[v].pop_front();
          word_index[v] = 0;
        end
        if (current[v] != null && src.word_ready(current[v], word_index[v]) &&
            (held[v] != 0 || (current[v].overrun && !current[v].overrun_done))) begin
          chosen = v;
          break;
        end
      end
    end
    if (chosen >= 0 && ctl.pace) begin
      int unsigned cost;
      cost = word_slots(current[chosen].words[word_index[chosen]]) * PACE_PER_SLOT;
      if (pace_budget < cost) chosen = -1;
      else pace_budget -= cost;
    end

    if (chosen >= 0) begin
      grm_packet pkt;
      word_t word;
      pkt  = current[chosen];
      word = pkt.words[word_index[chosen]];
      rx_valid <= 1'b1;
      rx_vc    <= VC_W'(chosen);
      rx_data  <= word.data;
      rx_flag  <= word.flag;
      sent_overrun = held[chosen] == 0;
      if (sent_overrun) begin
        pkt.overrun_done = 1'b1;
        ctl.overruns++;
      end else begin
        held[chosen]--;
      end
      last_vc = chosen;
      src.word_sent(chosen, tb_cycle);
      ctl.words_sent++;
      ctl.slots_sent += longint'(word_slots(word));
      if (pkt.bytes.size() != 0) ctl.words_to_address[pkt.bytes[0]]++;
      if (word_index[chosen] == 0) pkt.first_cycle = longint'(tb_cycle);
      sent_valid = 1'b1;
      sent_vc    = chosen;
      sent_word  = word;
      if (is_last(pkt, word_index[chosen])) begin
        pkt.last_cycle = longint'(tb_cycle);
        if (send_trace)
          $display("SEND <%0d,%0d> cycles %0d to %0d: %s, %s", PORT, chosen,
                   pkt.first_cycle, pkt.last_cycle, pkt.describe(), send_tag(pkt));
        ctl.packets_sent++;
        ctl.last_sent   = pkt;
        current[chosen] = null;
      end else begin
        word_index[chosen]++;
      end
    end else begin
      rx_valid <= 1'b0;
      rx_vc    <= '0;
      rx_data  <= '0;
      rx_flag  <= '0;
    end

    ctl.busy = sent_valid || src.running;
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      grm_packet next;
      if (current[v] != null) ctl.busy = 1'b1;
      next = current[v];
      if (next == null && ctl.queue[v].size() != 0) next = ctl.queue[v][0];
      waiting[v] = next != null && src.word_ready(next, current[v] != null ? word_index[v] : 0);
    end
  endtask

endmodule
