// ============================================================================
// grm_xsch_iter.sv : one request, grant and accept iteration
// ============================================================================

module grm_xsch_iter
  import grm_pkg::*;
  import grm_sched_pkg::*;
(
    input  logic      [NUM_PORTS-1:0] req      [NUM_PORTS][NUM_VCS],
    input  logic      [  NUM_VCS-1:0] vc_prio  [NUM_PORTS],
    input  logic      [NUM_PORTS-1:0] out_prio [NUM_PORTS],
    input  logic      [NUM_PORTS-1:0] owed     [NUM_PORTS][NUM_VCS],
    output in_match_t                 in_match [NUM_PORTS],
    output logic      [  NUM_VCS-1:0] vc_acc   [NUM_PORTS],
    output logic      [NUM_PORTS-1:0] out_won  [NUM_PORTS],
    output logic      [NUM_PORTS-1:0] last
);

  logic [NUM_PORTS-1:0] in_req [NUM_PORTS];
  logic [NUM_PORTS-1:0] out_req[NUM_PORTS];
  logic [NUM_PORTS-1:0] out_gnt[NUM_PORTS];
  logic [NUM_PORTS-1:0] in_gnt [NUM_PORTS];
  logic [  NUM_VCS-1:0] vc_got [NUM_PORTS];

  // ==========================================================================
  // Requests
  // ==========================================================================
  // An input asks every output that any of its VCs has a word for
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      in_req[i] = '0;
      for (int v = 0; v < NUM_VCS; v++) begin
        in_req[i] = in_req[i] | req[i][v];
      end
    end
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        out_req[j][i] = in_req[i][j];
      end
    end
  end

  // ==========================================================================
  // Grants
  // ==========================================================================
  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      out_gnt[j] = port_pick(out_req[j], out_prio[j]);
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        in_gnt[i][j] = out_gnt[j][i];
      end
      for (int v = 0; v < NUM_VCS; v++) begin
        vc_got[i][v] = (req[i][v] & in_gnt[i]) != '0;
      end
    end
  end

  // ==========================================================================
  // Acceptance
  // ==========================================================================
  // One VC per input, which takes every branch granted to it. The word is
  // the VC's last delivery when the outputs taken cover its owed branches.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      logic [NUM_PORTS-1:0] outs;
      logic [NUM_PORTS-1:0] owed_acc;
      vc_acc[i]      = vc_pick(vc_got[i], vc_prio[i]);
      in_match[i].vc = vc_of_onehot(vc_acc[i]);
      outs           = '0;
      owed_acc       = '0;
      for (int v = 0; v < NUM_VCS; v++) begin
        outs     = outs | (vc_acc[i][v] ? req[i][v] : '0);
        owed_acc = owed_acc | (vc_acc[i][v] ? owed[i][v] : '0);
      end
      in_match[i].outs  = outs & in_gnt[i];
      in_match[i].valid = vc_got[i] != '0;
      last[i]           = (owed_acc & ~in_match[i].outs) == '0;
    end
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        out_won[j][i] = in_match[i].outs[j];
      end
    end
  end

endmodule
