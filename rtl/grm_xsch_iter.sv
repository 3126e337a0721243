// ============================================================================
// grm_xsch_iter.sv : one request, grant and accept iteration
// ============================================================================

module grm_xsch_iter
  import grm_pkg::*;
  import grm_sched_pkg::*;
(
    input  logic      [NUM_PORTS-1:0] req      [NUM_PORTS][NUM_VCS],
    input  logic      [NUM_PORTS-1:0] hold,
    input  logic      [  NUM_VCS-1:0] vc_prio  [NUM_PORTS],
    input  logic      [NUM_PORTS-1:0] out_prio [NUM_PORTS],
    input  logic      [NUM_PORTS-1:0] owed     [NUM_PORTS][NUM_VCS],
    input  logic      [NUM_PORTS-1:0] cut_out,
    input  logic      [  NUM_VCS-1:0] cut_vc   [NUM_PORTS],
    output in_match_t                 in_match [NUM_PORTS],
    output logic      [NUM_PORTS-1:0] cut,
    output logic      [  NUM_VCS-1:0] vc_acc   [NUM_PORTS],
    output logic      [  NUM_VCS-1:0] vc_last  [NUM_PORTS],
    output logic      [  NUM_VCS-1:0] vc_cut   [NUM_PORTS],
    output logic      [NUM_PORTS-1:0] out_won  [NUM_PORTS],
    output logic      [NUM_PORTS-1:0] last
);

  logic [NUM_PORTS-1:0] in_req [NUM_PORTS];
  logic [NUM_PORTS-1:0] out_req[NUM_PORTS];
  logic [NUM_PORTS-1:0] out_gnt[NUM_PORTS];
  logic [NUM_PORTS-1:0] in_gnt [NUM_PORTS];
  logic [NUM_PORTS-1:0] got    [NUM_PORTS][NUM_VCS];
  logic [  NUM_VCS-1:0] vc_got [NUM_PORTS];
  logic [  NUM_VCS-1:0] vc_beaten[NUM_PORTS];
  logic [  NUM_VCS-1:0] vc_short [NUM_PORTS];
  logic [NUM_PORTS-1:0] req_cut  [NUM_PORTS][NUM_VCS];
  logic [NUM_PORTS-1:0] req_before[NUM_PORTS][NUM_VCS];

  // ==========================================================================
  // Round-robin order
  // ==========================================================================
  // The requesters that come before each requester are found from the
  // pointers alone, so a pick is one masked OR per requester instead of a
  // priority chain behind the requests. A requester inside the priority
  // mask is beaten by the lower ones inside it, one outside it by every
  // one inside and the lower ones outside.
  logic [NUM_PORTS-1:0] in_before[NUM_PORTS][NUM_PORTS];
  logic [  NUM_VCS-1:0] vc_before[NUM_PORTS][NUM_VCS];

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        logic [NUM_PORTS-1:0] lower;
        lower           = NUM_PORTS'((1 << i) - 1);
        in_before[j][i] = out_prio[j][i] ? out_prio[j] & lower : out_prio[j] | lower;
      end
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        logic [NUM_VCS-1:0] lower;
        lower           = NUM_VCS'((1 << v) - 1);
        vc_before[i][v] = vc_prio[i][v] ? vc_prio[i] & lower : vc_prio[i] | lower;
      end
    end
  end

  // ==========================================================================
  // Requests
  // ==========================================================================
  // An input asks every output that any of its VCs has a word for, unless
  // it is held for a slot of its own. The requests of the VCs ahead of each VC are gathered per output while the
  // outputs grant, so that acceptance needs one OR over the grants.
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_ahead
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      always_comb begin
        for (int j = 0; j < NUM_PORTS; j++) begin
          logic [NUM_VCS-1:0] ahead;
          for (int u = 0; u < NUM_VCS; u++) ahead[u] = req[i][u][j] && vc_before[i][v][u];
          req_before[i][v][j] = |ahead;
        end
      end
    end
  end

  // A VC that asks for fewer branches than it owes cannot finish its word,
  // and a request on a cut output is cut if granted. Both are known before
  // the grants.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        vc_short[i][v] = (owed[i][v] & ~req[i][v]) != '0;
        req_cut[i][v]  = req[i][v] & cut_out;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        logic [NUM_VCS-1:0] column;
        for (int v = 0; v < NUM_VCS; v++) column[v] = req[i][v][j];
        in_req[i][j] = |column && !hold[i];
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
      for (int i = 0; i < NUM_PORTS; i++) begin
        out_gnt[j][i] = out_req[j][i] && (out_req[j] & in_before[j][i]) == '0;
      end
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        in_gnt[i][j] = out_gnt[j][i];
      end
      for (int v = 0; v < NUM_VCS; v++) begin
        got[i][v]       = req[i][v] & in_gnt[i];
        vc_got[i][v]    = got[i][v] != '0;
        vc_beaten[i][v] = (req_before[i][v] & in_gnt[i]) != '0;
        vc_last[i][v] = !vc_short[i][v] && (req[i][v] & ~in_gnt[i]) == '0;
        vc_cut[i][v]  = cut_vc[i][v] || (req_cut[i][v] & in_gnt[i]) != '0;
      end
    end
  end

  // ==========================================================================
  // Acceptance
  // ==========================================================================
  // One VC per input, which takes every branch granted to it. The word is
  // the VC's last delivery when the outputs taken cover its owed branches,
  // and it is cut when its VC or one of those outputs is. Each result is
  // found per VC beside the pick and selected by it.
  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      logic [NUM_VCS-1:0] column;
      for (int v = 0; v < NUM_VCS; v++) begin
        vc_acc[i][v] = vc_got[i][v] && !vc_beaten[i][v];
      end
      for (int j = 0; j < NUM_PORTS; j++) begin
        for (int v = 0; v < NUM_VCS; v++) column[v] = got[i][v][j];
        in_match[i].outs[j] = (vc_acc[i] & column) != '0;
      end
      for (int b = 0; b < VC_W; b++) begin
        for (int v = 0; v < NUM_VCS; v++) column[v] = v[b];
        in_match[i].vc[b] = (vc_acc[i] & column) != '0;
      end
      in_match[i].valid = vc_got[i] != '0;
      last[i]           = (vc_acc[i] & vc_last[i]) != '0 || vc_got[i] == '0;
      cut[i]            = (vc_acc[i] & vc_cut[i]) != '0;
    end
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        out_won[j][i] = in_match[i].outs[j];
      end
    end
  end

endmodule
