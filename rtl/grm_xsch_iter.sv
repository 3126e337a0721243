// ============================================================================
// grm_xsch_iter.sv : one request, grant and accept iteration
// ============================================================================

module grm_xsch_iter
  import grm_pkg::*;
  import grm_sched_pkg::*;
(
    input  logic      [NUM_PORTS-1:0] req     [NUM_PORTS][NUM_VCS],
    input  logic      [  NUM_VCS-1:0] vc_prio [NUM_PORTS],
    input  logic      [NUM_PORTS-1:0] out_prio[NUM_PORTS],
    output in_match_t                 in_match[NUM_PORTS]
);

  logic [  NUM_VCS-1:0] vc_req  [NUM_PORTS];
  logic [  NUM_VCS-1:0] cand    [NUM_PORTS];
  logic [NUM_PORTS-1:0] cand_req[NUM_PORTS];
  logic [NUM_PORTS-1:0] out_req [NUM_PORTS];
  logic [NUM_PORTS-1:0] out_gnt [NUM_PORTS];

  // ==========================================================================
  // Candidate VC per input port
  // ==========================================================================
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        vc_req[i][v] = req[i][v] != '0;
      end
    end
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in
    grm_rr_arb #(
        .N(NUM_VCS)
    ) u_vc_arb (
        .req (vc_req[i]),
        .prio(vc_prio[i]),
        .gnt (cand[i])
    );
  end

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      cand_req[i] = '0;
      for (int v = 0; v < NUM_VCS; v++) begin
        if (cand[i][v]) begin
          cand_req[i] = cand_req[i] | req[i][v];
        end
      end
    end
  end

  // ==========================================================================
  // Output grants
  // ==========================================================================
  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        out_req[j][i] = cand_req[i][j];
      end
    end
  end

  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_out
    grm_rr_arb #(
        .N(NUM_PORTS)
    ) u_out_arb (
        .req (out_req[j]),
        .prio(out_prio[j]),
        .gnt (out_gnt[j])
    );
  end

  // ==========================================================================
  // Acceptance
  // ==========================================================================
  // The candidate asks only for branches of its own word, so an input takes
  // every grant it gets
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      in_match[i].vc = '0;
      for (int v = 0; v < NUM_VCS; v++) begin
        if (cand[i][v]) begin
          in_match[i].vc = VC_W'(v);
        end
      end
      for (int j = 0; j < NUM_PORTS; j++) begin
        in_match[i].outs[j] = out_gnt[j][i];
      end
      in_match[i].valid = in_match[i].outs != '0;
    end
  end

endmodule
