// ============================================================================
// grm_fv_xbar.sv : every grant leaves the crossbar once with its read word
// ============================================================================

module grm_fv_xbar
  import grm_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input out_grant_t [NUM_PORTS-1:0] grant_s7,
    input rd_data_t   [NUM_PORTS-1:0] rd_s7
);

  tx_slot_t [NUM_PORTS-1:0] slot_s8;

  grm_xbar u_xbar (
      .clk               (clk),
      .rst_n             (rst_n),
      .xsch_xbar_grant_s7(grant_s7),
      .ibuf_xbar_rd_s7   (rd_s7),
      .xbar_txp_slot_s8  (slot_s8)
  );

  // ==========================================================================
  // Reference
  // ==========================================================================
  // A grant registered at the commit meets the read data of its input port
  // and is presented to the transmit register of stage 8 in that cycle
  tx_slot_t [NUM_PORTS-1:0] expect_s8;

  always_comb begin
    for (int q = 0; q < NUM_PORTS; q++) begin
      expect_s8[q].grant     = grant_s7[q];
      expect_s8[q].word      = rd_s7[grant_s7[q].in_port].word;
      expect_s8[q].ecc_fatal = rd_s7[grant_s7[q].in_port].ecc_fatal;
    end
  end

  logic inputs_ok;
  always_comb begin
    inputs_ok = 1'b1;
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (grant_s7[q].valid && 32'(grant_s7[q].in_port) >= NUM_PORTS) inputs_ok = 1'b0;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic [NUM_PORTS-1:0] p_slot_valid;
  logic [NUM_PORTS-1:0] p_slot_grant;
  logic [NUM_PORTS-1:0] p_slot_word;

  for (genvar q = 0; q < NUM_PORTS; q++) begin : g_props
    assign p_slot_valid[q] = slot_s8[q].grant.valid == expect_s8[q].grant.valid;
    assign p_slot_grant[q] = !expect_s8[q].grant.valid || slot_s8[q].grant == expect_s8[q].grant;
    assign p_slot_word[q]  = !(expect_s8[q].grant.valid && expect_s8[q].grant.kind == SLOT_WORD)
                             || (slot_s8[q].word == expect_s8[q].word
                                 && slot_s8[q].ecc_fatal == expect_s8[q].ecc_fatal);
  end

`ifdef FORMAL
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
    assume (inputs_ok);
    if (rst_n) begin
      a_slot_valid : assert (&p_slot_valid);
      a_slot_grant : assert (&p_slot_grant);
      a_slot_word : assert (&p_slot_word);
    end
  end
`else
  a_slot_valid :
  assert property (@(posedge clk) disable iff (!rst_n) &p_slot_valid);
  a_slot_grant :
  assert property (@(posedge clk) disable iff (!rst_n) &p_slot_grant);
  a_slot_word :
  assert property (@(posedge clk) disable iff (!rst_n) &p_slot_word);
`endif

endmodule
