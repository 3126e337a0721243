// ============================================================================
// grm_conn_rsv.sv : multicast reservations, one per VN
// ============================================================================

module grm_conn_rsv
  import grm_pkg::*;
  import grm_sched_pkg::*;
  import grm_conn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input vn_inv_entry_t [NUM_PORTS-1:0][NUM_VNS-1:0]           cfg_conn_vn_inv,
    input logic          [NUM_PORTS-1:0][NUM_VCS-1:0]           conn_eligible,
    input logic          [NUM_PORTS-1:0][NUM_VCS-1:0]           conn_held,
    input logic          [NUM_PORTS-1:0][NUM_VCS-1:0][VN_W-1:0] conn_vn,

    output logic [NUM_PORTS-1:0][NUM_VCS-1:0] rsv_award
);

  // ==========================================================================
  // Requests per VN and input port
  // ==========================================================================
  // A waiting request was looked up with the live tables, which give its VN
  // one VC on its port, so the live inverse table names the only VC of the
  // port that can ask for the VN.
  //
  // A holder keeps asking for its VN. Its port sits at the VN's pointer, so
  // the VN's arbiter keeps choosing it and awards nothing new until the hold
  // ends, and the next award then goes to the first port after the holder.
  logic [NUM_VNS-1:0][NUM_PORTS-1:0] vn_ask;
  logic [NUM_VNS-1:0][NUM_PORTS-1:0] vn_gnt;
  logic [NUM_VNS-1:0][NUM_PORTS-1:0] vn_prio_q;
  logic [NUM_VNS-1:0][NUM_PORTS-1:0] vn_prio_d;
  logic [NUM_PORTS-1:0][NUM_VNS-1:0] port_gnt;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] asking;

  assign asking = conn_eligible | conn_held;

  for (genvar n = 0; n < NUM_VNS; n++) begin : g_vn
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_in
      assign vn_ask[n][p]   = cfg_conn_vn_inv[p][n].valid && !(^cfg_conn_vn_inv[p][n]) &&
                              asking[p][cfg_conn_vn_inv[p][n].vc];
      assign port_gnt[p][n] = vn_gnt[n][p];
    end

    // Prefix terms rather than a borrow chain, with the pointer resting on
    // the port chosen
    assign vn_gnt[n]    = port_pick(vn_ask[n], vn_prio_q[n]);
    assign vn_prio_d[n] = (vn_ask[n] != '0) ? vn_gnt[n] | port_above(vn_gnt[n]) : vn_prio_q[n];
  end

  // ==========================================================================
  // Awards
  // ==========================================================================
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_out_port
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_out_vc
      assign rsv_award[p][v] = conn_eligible[p][v] && port_gnt[p][conn_vn[p][v]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vn_prio_q <= '0;
    end else begin
      vn_prio_q <= vn_prio_d;
    end
  end

endmodule
