// ============================================================================
// grm_rr_arb.sv : round-robin arbiter with a thermometer pointer
// ============================================================================

module grm_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic [N-1:0] req,
    input  logic [N-1:0] prio,
    output logic [N-1:0] gnt
);

  logic [N-1:0] high_req;
  logic [N-1:0] high_gnt;
  logic [N-1:0] low_gnt;

  // Lowest requester at or above the pointer, else the lowest overall
  assign high_req = req & prio;
  assign high_gnt = high_req & (~high_req + N'(1));
  assign low_gnt  = req & (~req + N'(1));
  assign gnt      = (|high_req) ? high_gnt : low_gnt;

endmodule
