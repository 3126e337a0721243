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

    // Requests per input port, [input port][output port][output VC]
    input ovc_set_t   [NUM_PORTS-1:0]                             port_ask_s3,
    input ovc_set_t   [NUM_PORTS-1:0]                             port_rsv_s3,
    input ovc_state_t [NUM_PORTS-1:0][NUM_VCS-1:0]                ovc_state,
    input logic       [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] ovc_prio,
    input logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                xsch_conn_eep_full,
    input logic       [NUM_PORTS-1:0][NUM_VCS-1:0]                ovc_taken,
    input logic       [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] ovc_open_take,
    input logic       [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] ovc_open_keep,

    output logic     [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] conn_grant_s4
);

  // ==========================================================================
  // Round robin per output VC
  // ==========================================================================
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] grant_d;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] grant_open;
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
        assign req[p] = port_ask_s3[p][q][w];
        assign rsv[p] = port_rsv_s3[p][q][w];
      end

      // A reserved output VC grants only its reserving multicast
      assign masked = (rsv != '0) ? rsv : req;

      assign rr_gnt = port_pick(masked, ovc_prio[q][w]);

      // An owned output VC passes to its owner's next packet only when no
      // other input port asks for it
      assign owner_port = port_onehot(ovc_state[q][w].port);
      assign hand_over  = ovc_state[q][w].valid && !ovc_state[q][w].shared &&
                          ovc_state[q][w].fresh && req == owner_port &&
                          (rsv == '0 || rsv == owner_port);

      // An output VC that owes too many EEPs takes no new owner
      assign grant_d[q][w] = xsch_conn_eep_full[q][w] ? '0 :
                             !ovc_state[q][w].valid ? rr_gnt :
                             hand_over ? owner_port : '0;

      // A grant is dropped when the takes and ends of this cycle leave its
      // output VC neither free nor held alone by the granted port, which the
      // acceptance would otherwise test on the owner register at its start.
      // The late take selects last.
      assign grant_open[q][w] = ovc_taken[q][w] ? grant_d[q][w] & ovc_open_take[q][w] :
                                                  grant_d[q][w] & ovc_open_keep[q][w];
    end
  end

  // ==========================================================================
  // Grant register
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q <= '0;
    end else begin
      grant_q <= grant_open;
    end
  end

  assign conn_grant_s4 = grant_q;

endmodule
