// ============================================================================
// grm_txp_chk.sv : egress credit, port state and word assertions
// ============================================================================

module grm_txp_chk
  import grm_pkg::*;
#(
    parameter int unsigned PORT     = 1,
    parameter int unsigned CREDIT_W = 8
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input tx_slot_t                               xbar_txp_slot_s8,
    input logic                                   txp_port_up,
    input logic                                   rxp_txp_ready_next,
    input logic                                   codec_txp_link_up,
    input logic       [NUM_VCS-1:0]               codec_txp_credit,
    input link_word_t                             txp_codec_word,
    input logic       [NUM_VCS-1:0]               txp_xsch_credit_return,
    input second_spill_t                          txp_ibuf_drop,
    input logic       [NUM_VCS-1:0][CREDIT_W-1:0] credit_count,
    input logic       [NUM_VCS-1:0]               send_onehot,
    input logic       [NUM_VCS-1:0]               late_count,
    input logic       [NUM_VCS-1:0]               late_owed,
    input logic       [NUM_VCS-1:0]               late_pick
);

  // Checks start one cycle after reset so that rst_n stays a pure async net.
  // The flag starts low because a reset net that starts low has no edge in
  // simulation, and the design behind it is reset only at the first clock.
  logic active_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Word rules
  // ==========================================================================
  // Data bytes, then for the last word of a packet one EOP or EEP and FILL
  function automatic logic word_ok(word_t word);
    logic ended;
    ended = 1'b0;
    for (int unsigned k = 0; k < BYTES_W; k++) begin
      if (ended) begin
        if (!word.flag[k] || word.data[8*k+:8] != 8'(CTRL_FILL)) return 1'b0;
      end else if (word.flag[k]) begin
        if (word.data[8*k+:8] != 8'(CTRL_EOP) && word.data[8*k+:8] != 8'(CTRL_EEP)) return 1'b0;
        ended = 1'b1;
      end
    end
    return 1'b1;
  endfunction

  a_word_format :
  assert property (@(posedge clk) disable iff (!active_q) txp_codec_word.valid |-> word_ok(
      txp_codec_word.word
  ))
  else
    $error(
        "grm_txp %0d: malformed word %h on VC %0d", PORT, txp_codec_word.word, txp_codec_word.vc
    );

  // ==========================================================================
  // Port state
  // ==========================================================================
  logic       port_up_q;
  logic       link_up_q;
  logic       port_ready_q;
  logic [2:0] up_hist;
  logic       up_settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_up_q    <= 1'b0;
      link_up_q    <= 1'b0;
      port_ready_q <= 1'b0;
      up_hist      <= '0;
    end else begin
      port_up_q    <= txp_port_up;
      link_up_q    <= codec_txp_link_up;
      port_ready_q <= rxp_txp_ready_next;
      up_hist      <= {up_hist[1:0], txp_port_up};
    end
  end

  // Slots granted before a port-down pulse may still arrive for three cycles
  assign up_settled = txp_port_up && (&up_hist);

  a_send_port_up :
  assert property (@(posedge clk) disable iff (!active_q) (send_onehot != '0) |-> txp_port_up)
  else $error("grm_txp %0d: word sent while the port is down", PORT);

  a_pins_port_up :
  assert property (@(posedge clk) disable iff (!active_q) txp_codec_word.valid |-> port_up_q)
  else $error("grm_txp %0d: word on the pins registered while the port was down", PORT);

  a_pins_port_ready :
  assert property (@(posedge clk) disable iff (!active_q) txp_codec_word.valid |-> port_ready_q)
  else $error("grm_txp %0d: word on the pins while port_ready is low", PORT);

  a_pins_link_up :
  assert property (@(posedge clk) disable iff (!active_q) txp_codec_word.valid |-> link_up_q)
  else $error("grm_txp %0d: word on the pins registered while link_up was low", PORT);

  a_no_return_down :
  assert property (@(posedge clk) disable iff (!active_q)
    (txp_xsch_credit_return != '0) |-> port_up_q)
  else $error("grm_txp %0d: credit returned for a slot taken while the port was down", PORT);

  // Words lost at a port fall
  // Each slot word that is not taken is reported in the next cycle, and no
  // report comes from anywhere else, so two can never meet in one cycle.
  logic lost_word;
  logic lost_word_q;

  assign lost_word = xbar_txp_slot_s8.grant.valid && (xbar_txp_slot_s8.grant.kind == SLOT_WORD) &&
      !(up_settled && codec_txp_link_up && rxp_txp_ready_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_word_q <= 1'b0;
    end else begin
      lost_word_q <= lost_word;
    end
  end

  a_drop_per_lost_word :
  assert property (@(posedge clk) disable iff (!active_q) txp_ibuf_drop.valid == lost_word_q)
  else $error("grm_txp %0d: drop report %b for a lost slot word %b", PORT, txp_ibuf_drop.valid,
              lost_word_q);

  a_return_onehot :
  assert property (@(posedge clk) disable iff (!active_q) $countones(txp_xsch_credit_return) <= 1)
  else $error("grm_txp %0d: more than one credit returned in a cycle", PORT);

  // ==========================================================================
  // Codec credits
  // ==========================================================================
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    a_credit_not_negative :
    assert property (@(posedge clk) disable iff (!active_q)
      send_onehot[v] |-> (credit_count[v] != '0) || codec_txp_credit[v])
    else $error("grm_txp %0d: word sent on VC %0d without a codec credit", PORT, v);

    a_credit_no_overflow :
    assert property (@(posedge clk) disable iff (!active_q)
      (codec_txp_credit[v] && !send_onehot[v]) |-> (credit_count[v] != '1))
    else $error("grm_txp %0d: codec credit count of VC %0d overflows", PORT, v);
  end

  // ==========================================================================
  // Second word of a deleted tail
  // ==========================================================================
  // Owed from the deleted tail until its own slot, an EEP or port down, and
  // no word of the VC goes before it
  out_grant_t               grant;
  logic                     owes_second;
  logic       [NUM_VCS-1:0] second_owed_q;

  assign grant = xbar_txp_slot_s8.grant;
  assign owes_second = grant.valid && (grant.kind == SLOT_WORD) && grant.del && !grant.head &&
      grant.tail && grant.tail_past0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_owed_q <= '0;
    end else if (!up_settled) begin
      second_owed_q <= '0;
    end else if (grant.valid && grant.kind != SLOT_IDLE) begin
      second_owed_q[grant.out_vc] <= owes_second;
    end
  end

  a_second_owed :
  assert property (@(posedge clk) disable iff (!active_q || !up_settled)
    (grant.valid && (grant.kind == SLOT_SECOND)) |-> second_owed_q[grant.out_vc])
  else $error("grm_txp %0d: second slot without a deleted tail before it", PORT);

  a_second_first :
  assert property (@(posedge clk) disable iff (!active_q || !up_settled)
    (grant.valid && (grant.kind == SLOT_WORD)) |-> !second_owed_q[grant.out_vc])
  else $error("grm_txp %0d: word sent ahead of the second word its VC owes", PORT);

  // ==========================================================================
  // Counts of forgotten packets
  // ==========================================================================
  // Each VC holds one count until it is sent
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_late
    a_late_not_lost :
    assert property (@(posedge clk) disable iff (!active_q)
      late_count[v] |-> !late_owed[v] || late_pick[v])
    else $error("grm_txp %0d: count of a forgotten packet on VC %0d overwrites an unsent one",
                PORT, v);
  end

endmodule
