// ============================================================================
// grm_txp.sv : egress realignment, EEP insertion and credit tracking
// ============================================================================

module grm_txp
  import grm_pkg::*;
#(
    parameter int unsigned PORT = 1
) (
    input logic clk,
    input logic rst_n,

    input tx_slot_t               xbar_txp_slot_s8,
    input logic                   txp_port_up,
    input logic                   rxp_txp_ready_next,
    input logic                   codec_txp_link_up,
    input logic     [NUM_VCS-1:0] codec_txp_credit,

    input pkt_seq_state_t [NUM_PORTS-1:0]              ibuf_txp_seq,
    input second_peer_t   [NUM_PORTS-1:0][NUM_VCS-1:0] txp_txp_peer,

    output link_word_t                  txp_codec_word,
    output logic          [NUM_VCS-1:0] txp_xsch_credit_return,
    output second_spill_t [NUM_VCS-1:0] txp_ibuf_spill,
    output second_spill_t               txp_ibuf_drop,
    output second_spill_t               txp_ibuf_late,
    output second_peer_t  [NUM_VCS-1:0] txp_peer,
    output port_events_t                txp_stat_events
);

  localparam int unsigned RES_BYTES = BYTES_W - 1;
  localparam int unsigned RES_W = 8 * RES_BYTES;
  localparam int unsigned CREDIT_W = 8;
  localparam int unsigned UP_HIST = 3;
  localparam int unsigned HOLDERS = NUM_PORTS * NUM_VCS;

  typedef enum logic [1:0] {
    VC_PASS,
    VC_OWE_EEP,
    VC_DROP
  } vc_state_e;

  localparam word_t EEP_WORD = '{flag: '1, data: DATA_W'(CTRL_EEP)};

  // ==========================================================================
  // Slot decode
  // ==========================================================================
  out_grant_t               grant;
  word_t                    in_word;
  logic       [   VC_W-1:0] out_vc;
  logic       [UP_HIST-1:0] up_hist;
  logic                     port_ok;
  logic                     slot_ok;
  logic                     slot_live;
  logic                     is_word;
  logic                     is_second;
  logic                     is_eep;
  logic                     held_head;
  logic                     charged;
  word_t                    shifted;

  assign grant   = xbar_txp_slot_s8.grant;
  assign in_word = xbar_txp_slot_s8.word;
  assign out_vc  = grant.out_vc;

  // A slot is taken only if the port stayed up since its grant three cycles
  // ago. A short port-down pulse clears the credits that such a slot used.
  // port_up follows link_up a cycle late, so the slot of the cycle in which
  // link_up falls is dropped here, or its word would reach the pins in the
  // second cycle of the fall.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_hist <= '0;
    end else begin
      up_hist <= {up_hist[UP_HIST-2:0], txp_port_up};
    end
  end

  assign port_ok   = txp_port_up && codec_txp_link_up && (&up_hist);

  // A slot's word reaches the pins in the next cycle, so the slot is also
  // dropped when port_ready is about to fall. tx_valid then stays low in the
  // first cycle of a disable or a flush, and the word is reported as lost.
  assign slot_ok   = port_ok && rxp_txp_ready_next;
  assign slot_live = grant.valid && slot_ok;
  assign is_word   = slot_live && (grant.kind == SLOT_WORD);
  assign is_second = slot_live && (grant.kind == SLOT_SECOND);
  assign is_eep    = slot_live && (grant.kind == SLOT_EEP);

  // A deleted head that is not the tail produces no output word
  assign held_head = grant.del && grant.head && !grant.tail;
  assign charged   = is_second || is_eep || (is_word && !held_head);

  // Bytes 1..7 moved down to byte 0, FILL in byte 7
  assign shifted.data = {8'(CTRL_FILL), in_word.data[DATA_W-1:8]};
  assign shifted.flag = {1'b1, in_word.flag[BYTES_W-1:1]};

  // ==========================================================================
  // Per output VC state
  // ==========================================================================
  vc_state_e [NUM_VCS-1:0]                vc_state;
  logic      [NUM_VCS-1:0]                res_valid;
  logic      [NUM_VCS-1:0][    RES_W-1:0] res_data;
  logic      [NUM_VCS-1:0][RES_BYTES-1:0] res_flag;
  logic      [NUM_VCS-1:0]                second_valid;
  logic      [NUM_VCS-1:0][   PORT_W-1:0] second_port;
  logic      [NUM_VCS-1:0][     VC_W-1:0] second_vc;
  pkt_seq_t  [NUM_VCS-1:0]                second_seq;
  pkt_age_e  [NUM_VCS-1:0]                second_age;
  logic      [NUM_VCS-1:0]                second_counted;

  vc_state_e                          state_now;
  vc_state_e                          state_next;
  logic      [  RES_W-1:0]            res_data_now;
  logic      [RES_BYTES-1:0]          res_flag_now;
  logic                               second_now;
  logic                               res_load;
  logic                               res_clear;
  logic                               second_load;
  logic                               second_clear;
  logic                               second_spill;
  logic      [  NUM_VCS-1:0]          second_report;

  logic                               send_valid;
  word_t                              send_word;
  logic                               drop_credit;

  assign state_now     = vc_state[out_vc];
  assign res_data_now  = res_data[out_vc];
  assign res_flag_now  = res_flag[out_vc];
  assign second_now    = second_valid[out_vc];

  // ==========================================================================
  // Slot actions
  // ==========================================================================
  always_comb begin
    send_valid  = 1'b0;
    send_word   = in_word;
    drop_credit = 1'b0;
    state_next  = state_now;
    res_load    = 1'b0;
    res_clear   = 1'b0;
    second_load = 1'b0;
    second_clear = 1'b0;
    second_spill = 1'b0;

    if (is_word) begin
      if (state_now == VC_DROP) begin
        drop_credit = charged;
        res_clear   = 1'b1;
        if (grant.tail) begin
          state_next = VC_PASS;
        end

      end else if ((state_now == VC_OWE_EEP) || xbar_txp_slot_s8.ecc_fatal) begin
        res_clear = 1'b1;
        if (!charged) begin
          state_next = VC_OWE_EEP;
        end else begin
          send_valid = 1'b1;
          send_word  = EEP_WORD;
          state_next = grant.tail ? VC_PASS : VC_DROP;
        end

      end else if (!grant.del) begin
        send_valid = 1'b1;

      end else if (held_head) begin
        res_load = 1'b1;

      end else if (grant.head) begin
        send_valid = 1'b1;
        send_word  = shifted;

      end else begin
        send_valid     = 1'b1;
        send_word.data = {in_word.data[7:0], res_data_now};
        send_word.flag = {in_word.flag[0], {RES_BYTES{1'b0}}};
        second_load    = grant.tail && grant.tail_past0;
        res_load       = !grant.tail || second_load;
        res_clear      = grant.tail && !second_load;
      end
    end

    // The second word of a deleted tail is the tail's bytes 1 to 7 held in
    // the residue, granted later with a credit of its own
    if (is_second) begin
      send_valid     = second_now;
      send_word.data = {8'(CTRL_FILL), res_data_now};
      send_word.flag = {1'b1, res_flag_now};
      drop_credit    = !second_now;
      res_clear      = 1'b1;
      second_clear   = 1'b1;
    end

    // Bytes held back by header deletion are discarded. A second word still
    // owed belongs to a packet whose input is done, so its spill is reported
    // from here.
    if (is_eep) begin
      res_clear    = 1'b1;
      second_clear = 1'b1;
      second_spill = second_now;
      state_next   = VC_PASS;
      if (state_now == VC_DROP) begin
        drop_credit = 1'b1;
      end else begin
        send_valid = 1'b1;
        send_word  = EEP_WORD;
      end
    end
  end

  // ==========================================================================
  // Packet numbers of held second words
  // ==========================================================================
  // While the input buffer keeps a packet's mark (its number at most
  // PKT_KEPT behind the open packet), a discarded second word is reported by
  // number and the mark counts the packet once. The outputs holding second
  // words of one kept packet find each other by input VC and number, and
  // each keeps that set of peers when the mark is forgotten. From then on a
  // discard counts unless a peer has already discarded, and of peers that
  // discard in one cycle only the lowest numbered output counts.
  pkt_seq_t                             read_seq;
  second_peer_t [HOLDERS-1:0]           peer_all;
  logic         [HOLDERS-1:0]           peer_lost;
  logic         [HOLDERS-1:0]           peer_left;
  logic         [NUM_VCS-1:0][HOLDERS-1:0] second_peers;
  logic         [NUM_VCS-1:0][HOLDERS-1:0] peers_next;
  pkt_seq_t     [NUM_VCS-1:0]           held_open;
  logic         [NUM_VCS-1:0]           held_mark;
  logic         [NUM_VCS-1:0]           held_flush;
  logic         [NUM_VCS-1:0]           at_oldest;
  logic         [NUM_VCS-1:0]           mark_ok;
  pkt_age_e     [NUM_VCS-1:0]           age_next;
  logic         [NUM_VCS-1:0]           counted_next;
  logic         [NUM_VCS-1:0]           discard;
  logic         [NUM_VCS-1:0]           leaving;
  logic         [NUM_VCS-1:0]           lost_q;
  logic         [NUM_VCS-1:0]           left_q;
  logic         [NUM_VCS-1:0]           late_pend;
  logic         [NUM_VCS-1:0]           late_count;

  always_comb begin
    read_seq = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (grant.in_port == PORT_W'(p)) read_seq = ibuf_txp_seq[p].rd_seq;
    end
  end

  assign peer_all = txp_txp_peer;

  always_comb begin
    for (int unsigned g = 0; g < HOLDERS; g++) begin
      peer_lost[g] = peer_all[g].lost;
      peer_left[g] = peer_all[g].left;
    end
  end

  always_comb begin
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      held_open[v]  = '0;
      held_mark[v]  = 1'b0;
      held_flush[v] = 1'b0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (second_port[v] == PORT_W'(p)) begin
          held_open[v]  = ibuf_txp_seq[p].open_seq[second_vc[v]];
          held_mark[v]  = ibuf_txp_seq[p].counted[second_vc[v]][second_seq[v]];
          held_flush[v] = ibuf_txp_seq[p].flush;
        end
      end

      at_oldest[v] = (second_age[v] != PKT_GONE)
                  && (held_open[v] - second_seq[v] == pkt_seq_t'(PKT_KEPT));
      if (held_flush[v]) begin
        age_next[v] = PKT_GONE;
      end else if (at_oldest[v]) begin
        age_next[v] = PKT_OLDEST;
      end else if (second_age[v] == PKT_OLDEST) begin
        age_next[v] = PKT_GONE;
      end else begin
        age_next[v] = second_age[v];
      end

      // The mark of the oldest packet is cleared when the next tail leaves,
      // so it is read only up to then. The marks are still valid in the
      // first cycle of a flush.
      mark_ok[v] = (second_age[v] == PKT_LIVE) || at_oldest[v];
    end
  end

  // Peers are found by input VC and number while kept, and after that
  // only the ones that leave are dropped
  always_comb begin
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      for (int unsigned g = 0; g < HOLDERS; g++) begin
        peers_next[v][g] = 1'b0;
        if (g != PORT * NUM_VCS + v) begin
          if (second_age[v] != PKT_GONE) begin
            peers_next[v][g] = peer_all[g].held && peer_all[g].kept
                            && peer_all[g].in_port == second_port[v]
                            && peer_all[g].in_vc == second_vc[v]
                            && peer_all[g].seq == second_seq[v];
          end else begin
            peers_next[v][g] = second_peers[v][g] && !peer_left[g];
          end
        end
      end
      counted_next[v] = second_counted[v] || (mark_ok[v] && held_mark[v])
                     || (|(second_peers[v] & peer_lost));
    end
  end

  // A second word is discarded by a close in its slot, or by the port going
  // down, which reports every VC's held word at once. A kept packet is
  // reported at once, a forgotten one a cycle later, when the discards of
  // its peers in the same cycle are known.
  always_comb begin
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      logic [HOLDERS-1:0] lower;
      for (int unsigned g = 0; g < HOLDERS; g++) begin
        lower[g] = g < PORT * NUM_VCS + v;
      end

      discard[v] = (second_spill && out_vc == VC_W'(v)) || (!txp_port_up && second_valid[v]);
      leaving[v] = discard[v] || (is_second && second_now && out_vc == VC_W'(v));
      second_report[v] = discard[v] && (age_next[v] == PKT_LIVE
                                        || (age_next[v] == PKT_OLDEST && !counted_next[v]));
      late_count[v] = late_pend[v] && !second_counted[v]
                   && !(|(second_peers[v] & peer_lost & lower));
    end
  end

  // ==========================================================================
  // State registers
  // ==========================================================================
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    logic this_vc;

    assign this_vc = slot_live && (out_vc == VC_W'(v));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        vc_state[v]  <= VC_PASS;
        res_valid[v] <= 1'b0;
      end else if (!txp_port_up) begin
        vc_state[v]  <= VC_PASS;
        res_valid[v] <= 1'b0;
      end else if (this_vc) begin
        vc_state[v]  <= state_next;
        res_valid[v] <= res_load || (res_valid[v] && !res_clear);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        second_valid[v] <= 1'b0;
      end else if (!txp_port_up) begin
        second_valid[v] <= 1'b0;
      end else if (this_vc) begin
        second_valid[v] <= second_load || (second_valid[v] && !second_clear);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        res_data[v] <= '0;
        res_flag[v] <= '0;
      end else if (this_vc && res_load) begin
        res_data[v] <= in_word.data[DATA_W-1:8];
        res_flag[v] <= in_word.flag[BYTES_W-1:1];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        second_port[v] <= '0;
        second_vc[v]   <= '0;
        second_seq[v]  <= '0;
      end else if (this_vc && second_load) begin
        second_port[v] <= grant.in_port;
        second_vc[v]   <= grant.in_vc;
        second_seq[v]  <= read_seq;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        second_age[v]     <= PKT_LIVE;
        second_counted[v] <= 1'b0;
        second_peers[v]   <= '0;
      end else if (this_vc && second_load) begin
        second_age[v]     <= PKT_LIVE;
        second_counted[v] <= 1'b0;
        second_peers[v]   <= '0;
      end else begin
        second_age[v]     <= age_next[v];
        second_counted[v] <= counted_next[v];
        second_peers[v]   <= peers_next[v];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lost_q[v]    <= 1'b0;
        left_q[v]    <= 1'b0;
        late_pend[v] <= 1'b0;
      end else begin
        lost_q[v]    <= discard[v];
        left_q[v]    <= leaving[v];
        late_pend[v] <= discard[v] && age_next[v] == PKT_GONE;
      end
    end

    always_comb begin
      txp_peer[v].held    = second_valid[v];
      txp_peer[v].lost    = lost_q[v];
      txp_peer[v].left    = left_q[v];
      txp_peer[v].kept    = second_age[v] != PKT_GONE;
      txp_peer[v].in_port = second_port[v];
      txp_peer[v].in_vc   = second_vc[v];
      txp_peer[v].seq     = second_seq[v];
    end
  end

  // ==========================================================================
  // Counts of forgotten packets
  // ==========================================================================
  // One count leaves per cycle. A VC raises its next count at least eight
  // cycles after the last one, because its output VC must first take a new
  // tail and see six more tails leave its input, so every count is sent
  // before the VC can owe another.
  logic [NUM_VCS-1:0]               late_owed;
  logic [NUM_VCS-1:0][PORT_W-1:0]   late_port;
  logic [NUM_VCS-1:0][  VC_W-1:0]   late_vc;
  logic [NUM_VCS-1:0]               late_pick;
  logic [NUM_VCS-1:0]               late_prio_q;
  logic [   VC_W-1:0]               late_pick_vc;

  grm_rr_arb #(
      .N(NUM_VCS)
  ) u_late_arb (
      .req (late_owed),
      .prio(late_prio_q),
      .gnt (late_pick)
  );

  assign late_pick_vc = vc_of_onehot(late_pick);

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_late
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        late_owed[v] <= 1'b0;
      end else begin
        late_owed[v] <= late_count[v] || (late_owed[v] && !late_pick[v]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        late_port[v] <= '0;
        late_vc[v]   <= '0;
      end else if (late_count[v]) begin
        late_port[v] <= second_port[v];
        late_vc[v]   <= second_vc[v];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_prio_q <= '0;
    end else if (late_owed != '0) begin
      late_prio_q <= ~((late_pick << 1) - NUM_VCS'(1));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txp_ibuf_late.valid <= 1'b0;
    end else begin
      txp_ibuf_late.valid <= late_owed != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txp_ibuf_late.in_port <= '0;
      txp_ibuf_late.in_vc   <= '0;
    end else if (late_owed != '0) begin
      txp_ibuf_late.in_port <= late_port[late_pick_vc];
      txp_ibuf_late.in_vc   <= late_vc[late_pick_vc];
    end
  end

  assign txp_ibuf_late.seq = '0;
  assign txp_ibuf_late.age = PKT_GONE;

  // ==========================================================================
  // Words dropped with their port
  // ==========================================================================
  // A slot whose port fell after its grant, or whose port_ready falls
  // before its word would reach the pins, discards its word. The word's
  // packet is at most two tails behind its input's open packet here, so it
  // is still kept and is reported by number. Every lost word comes from this
  // cycle's slot, so one entry per cycle is enough.
  logic drop_word;

  assign drop_word = grant.valid && !slot_ok && (grant.kind == SLOT_WORD);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txp_ibuf_drop.valid <= 1'b0;
    end else begin
      txp_ibuf_drop.valid <= drop_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txp_ibuf_drop.in_port <= '0;
      txp_ibuf_drop.in_vc   <= '0;
      txp_ibuf_drop.seq     <= '0;
    end else if (drop_word) begin
      txp_ibuf_drop.in_port <= grant.in_port;
      txp_ibuf_drop.in_vc   <= grant.in_vc;
      txp_ibuf_drop.seq     <= read_seq;
    end
  end

  assign txp_ibuf_drop.age = PKT_LIVE;

  // ==========================================================================
  // Codec credits
  // ==========================================================================
  logic [NUM_VCS-1:0][CREDIT_W-1:0] credit_count;
  logic [NUM_VCS-1:0]               send_onehot;

  assign send_onehot = send_valid ? NUM_VCS'(1) << out_vc : '0;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_credit
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_count[v] <= '0;
      end else if (!txp_port_up) begin
        credit_count[v] <= '0;
      end else if (codec_txp_credit[v] != send_onehot[v]) begin
        credit_count[v] <= codec_txp_credit[v] ? credit_count[v] + 1'b1 : credit_count[v] - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Output registers
  // ==========================================================================
  logic         send_eop;
  logic         send_eep;
  port_events_t events_next;
  port_events_t events_q;

  always_comb begin
    send_eop = 1'b0;
    send_eep = 1'b0;
    for (int unsigned k = 0; k < BYTES_W; k++) begin
      send_eop |= send_word.flag[k] && (send_word.data[8*k+:8] == 8'(CTRL_EOP));
      send_eep |= send_word.flag[k] && (send_word.data[8*k+:8] == 8'(CTRL_EEP));
    end
  end

  always_comb begin
    events_next           = '0;
    events_next.tx_packet = send_valid && (send_eop || send_eep);
    events_next.tx_eep    = send_valid && send_eep;
    events_next.tx_vc     = events_next.tx_packet ? out_vc : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txp_codec_word.valid <= 1'b0;
    end else begin
      txp_codec_word.valid <= send_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txp_codec_word.vc   <= '0;
      txp_codec_word.word <= '0;
    end else if (send_valid) begin
      txp_codec_word.vc   <= out_vc;
      txp_codec_word.word <= send_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txp_xsch_credit_return <= '0;
      events_q               <= '0;
    end else begin
      txp_xsch_credit_return <= drop_credit ? NUM_VCS'(1) << out_vc : '0;
      events_q               <= events_next;
    end
  end

  // The codec voids a word on the pins in the cycle link_up falls, so that
  // word is not counted as sent
  always_comb begin
    txp_stat_events = events_q;
    if (!codec_txp_link_up) begin
      txp_stat_events.tx_packet = 1'b0;
      txp_stat_events.tx_eep    = 1'b0;
      txp_stat_events.tx_vc     = '0;
    end
  end

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_report
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        txp_ibuf_spill[v].valid <= 1'b0;
      end else begin
        txp_ibuf_spill[v].valid <= second_report[v];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        txp_ibuf_spill[v].in_port <= '0;
        txp_ibuf_spill[v].in_vc   <= '0;
        txp_ibuf_spill[v].seq     <= '0;
        txp_ibuf_spill[v].age     <= PKT_LIVE;
      end else if (second_report[v]) begin
        txp_ibuf_spill[v].in_port <= second_port[v];
        txp_ibuf_spill[v].in_vc   <= second_vc[v];
        txp_ibuf_spill[v].seq     <= second_seq[v];
        txp_ibuf_spill[v].age     <= age_next[v];
      end
    end
  end

endmodule
