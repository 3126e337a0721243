// ============================================================================
// grm_xbar_chk.sv : crossbar grant and word assertions
// ============================================================================

module grm_xbar_chk
  import grm_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input out_grant_t [NUM_PORTS-1:0] xsch_xbar_grant_s7,
    input rd_data_t   [NUM_PORTS-1:0] ibuf_xbar_rd_s7,
    input tx_slot_t   [NUM_PORTS-1:0] xbar_txp_slot_s8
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
  // Every grant once, with the word read for it
  // ==========================================================================
  for (genvar q = 0; q < NUM_PORTS; q++) begin : g_out
    logic [PORT_W-1:0] source;
    logic              carries_word;
    assign source       = xsch_xbar_grant_s7[q].in_port;
    assign carries_word = xsch_xbar_grant_s7[q].valid && xsch_xbar_grant_s7[q].kind == SLOT_WORD;

    a_slot_valid :
    assert property (@(posedge clk) disable iff (!active_q)
        xbar_txp_slot_s8[q].grant.valid == xsch_xbar_grant_s7[q].valid)
    else $error("grm_xbar %0d: slot valid differs from its grant", q);

    a_slot_grant :
    assert property (@(posedge clk) disable iff (!active_q)
        xsch_xbar_grant_s7[q].valid |-> xbar_txp_slot_s8[q].grant == xsch_xbar_grant_s7[q])
    else $error("grm_xbar %0d: slot fields differ from its grant", q);

    a_slot_word :
    assert property (@(posedge clk) disable iff (!active_q)
        carries_word |-> 32'(source) < NUM_PORTS
                         && xbar_txp_slot_s8[q].word == ibuf_xbar_rd_s7[source].word
                         && xbar_txp_slot_s8[q].ecc_fatal == ibuf_xbar_rd_s7[source].ecc_fatal)
    else $error("grm_xbar %0d: slot word is not the read of input port %0d", q, source);
  end

endmodule
