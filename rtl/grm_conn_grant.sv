// ============================================================================
// grm_conn_grant.sv : output VC grant stage of the allocator
// ============================================================================

module grm_conn_grant
  import grm_pkg::*;
  import grm_sched_pkg::*;
  import grm_conn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input ovc_set_t   [NUM_PORTS-1:0][NUM_VCS-1:0]                conn_ask_s3,
    input ovc_set_t   [NUM_PORTS-1:0][NUM_VCS-1:0]                conn_rsv_s3,
    input ovc_owner_t [NUM_PORTS-1:0][NUM_VCS-1:0]                ovc_owner,
    input logic       [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] ovc_prio,

    output logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] conn_grant_s4
);

  // ==========================================================================
  // Requests per input port
  // ==========================================================================
  // The VN map gives a VN at most one VC per port, so the input port names the
  // requester of an output VC and the VCs of a port can be merged first
  ovc_set_t [NUM_PORTS-1:0] port_ask;
  ovc_set_t [NUM_PORTS-1:0] port_rsv;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_merge_port
    for (genvar q = 0; q < NUM_PORTS; q++) begin : g_merge_out
      for (genvar w = 0; w < NUM_VCS; w++) begin : g_merge
        logic [NUM_VCS-1:0] ask_by_vc;
        logic [NUM_VCS-1:0] rsv_by_vc;
        for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
          assign ask_by_vc[v] = conn_ask_s3[p][v][q][w];
          assign rsv_by_vc[v] = conn_rsv_s3[p][v][q][w];
        end
        assign port_ask[p][q][w] = |ask_by_vc;
        assign port_rsv[p][q][w] = |rsv_by_vc;
      end
    end
  end

  // ==========================================================================
  // Round robin per output VC
  // ==========================================================================
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] grant_d;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] grant_q;

  for (genvar q = 0; q < NUM_PORTS; q++) begin : g_port
    for (genvar w = 0; w < NUM_VCS; w++) begin : g_vc
      logic [NUM_PORTS-1:0] req;
      logic [NUM_PORTS-1:0] rsv;
      logic [NUM_PORTS-1:0] masked;
      logic [NUM_PORTS-1:0] rr_gnt;
      logic [NUM_PORTS-1:0] owner_port;
      logic                 hand_over;

      for (genvar p = 0; p < NUM_PORTS; p++) begin : g_in
        assign req[p] = port_ask[p][q][w];
        assign rsv[p] = port_rsv[p][q][w];
      end

      // A reserved output VC grants only its reserving multicast
      assign masked = (rsv != '0) ? req & rsv : req;

      grm_rr_arb #(
          .N(NUM_PORTS)
      ) u_arb (
          .req (masked),
          .prio(ovc_prio[q][w]),
          .gnt (rr_gnt)
      );

      // An owned output VC passes to its owner's next packet only when no
      // other input port asks for it
      assign owner_port = NUM_PORTS'(1) << ovc_owner[q][w].port;
      assign hand_over  = !ovc_owner[q][w].shared && req == owner_port && masked == owner_port;

      assign grant_d[q][w] = !ovc_owner[q][w].valid ? rr_gnt :
                             hand_over ? owner_port : '0;
    end
  end

  // ==========================================================================
  // Grant register
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q <= '0;
    end else begin
      grant_q <= grant_d;
    end
  end

  assign conn_grant_s4 = grant_q;

endmodule
