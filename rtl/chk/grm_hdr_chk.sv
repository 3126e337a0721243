// ============================================================================
// grm_hdr_chk.sv : lookup arbitration and result assertions
// ============================================================================

module grm_hdr_chk
  import grm_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic        [  NUM_PORTS-1:0][NUM_VCS-1:0] ibuf_hdr_req_valid,
    input logic        [  NUM_PORTS-1:0][NUM_VCS-1:0] hdr_ibuf_ack,
    input lookup_res_t [NUM_LOOKUPS-1:0]              hdr_conn_result
);

  // A request waits for at most every other requester to be picked once,
  // plus the cycle between its pick and its lookup
  localparam int unsigned MAX_WAIT = (NUM_IN_VCS + NUM_LOOKUPS - 2) / NUM_LOOKUPS + 1;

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

  logic        [NUM_PORTS-1:0][NUM_VCS-1:0] acked_q;
  int unsigned                              num_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acked_q <= '0;
    end else begin
      acked_q <= hdr_ibuf_ack;
    end
  end

  always_comb begin
    num_valid = 0;
    for (int unsigned k = 0; k < NUM_LOOKUPS; k++) begin
      num_valid += 32'(hdr_conn_result[k].valid);
    end
  end

  // ==========================================================================
  // Acknowledge
  // ==========================================================================
  a_ack_count :
  assert property (@(posedge clk) disable iff (!active_q) $countones(hdr_ibuf_ack) <= NUM_LOOKUPS)
  else $error("grm_hdr: more than %0d acknowledges in one cycle", NUM_LOOKUPS);

  a_ack_requested :
  assert property (@(posedge clk) disable iff (!active_q)
    (hdr_ibuf_ack & ~ibuf_hdr_req_valid) == '0)
  else $error("grm_hdr: acknowledge without a request");

  // ==========================================================================
  // Results
  // ==========================================================================
  a_result_count :
  assert property (@(posedge clk) disable iff (!active_q) num_valid == $countones(acked_q))
  else $error("grm_hdr: %0d results for %0d acknowledged requests", num_valid, $countones(acked_q));

  for (genvar k = 0; k < NUM_LOOKUPS; k++) begin : g_result
    a_result_acked :
    assert property (@(posedge clk) disable iff (!active_q)
      hdr_conn_result[k].valid |->
        acked_q[hdr_conn_result[k].in_port][hdr_conn_result[k].in_vc])
    else $error("grm_hdr: result %0d for an input VC not acknowledged", k);
  end

  a_result_distinct :
  assert property (@(posedge clk) disable iff (!active_q)
    (hdr_conn_result[0].valid && hdr_conn_result[1].valid) |->
      ({hdr_conn_result[0].in_port, hdr_conn_result[0].in_vc} !=
       {hdr_conn_result[1].in_port, hdr_conn_result[1].in_vc}))
  else $error("grm_hdr: both results for one input VC");

  // ==========================================================================
  // No starvation
  // ==========================================================================
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      int unsigned wait_cycles;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_cycles <= 0;
        end else if (!ibuf_hdr_req_valid[p][v] || hdr_ibuf_ack[p][v]) begin
          wait_cycles <= 0;
        end else begin
          wait_cycles <= wait_cycles + 1;
        end
      end

      a_no_starve :
      assert property (@(posedge clk) disable iff (!active_q) wait_cycles <= MAX_WAIT)
      else $error("grm_hdr: request of port %0d VC %0d waits %0d cycles", p, v, wait_cycles);
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================
  logic [LKERR_UNMAPPED:LKERR_NONE] cover_lookup_err;

  always_comb begin
    cover_lookup_err = '0;
    for (int unsigned k = 0; k < NUM_LOOKUPS; k++) begin
      if (hdr_conn_result[k].valid) cover_lookup_err[hdr_conn_result[k].err] = 1'b1;
    end
  end

  c_lookup_bad_path :
  cover property (@(posedge clk) disable iff (!rst_n) cover_lookup_err[LKERR_BAD_PATH]);
  c_lookup_bad_route :
  cover property (@(posedge clk) disable iff (!rst_n) cover_lookup_err[LKERR_BAD_ROUTE]);
  c_lookup_no_vc :
  cover property (@(posedge clk) disable iff (!rst_n) cover_lookup_err[LKERR_NO_VC]);
  c_lookup_parity :
  cover property (@(posedge clk) disable iff (!rst_n) cover_lookup_err[LKERR_PARITY]);
  c_lookup_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n) cover_lookup_err[LKERR_UNMAPPED]);

endmodule
