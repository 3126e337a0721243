// ============================================================================
// grm_conn_chk.sv : output VC ownership invariants
// ============================================================================

module grm_conn_chk
  import grm_pkg::*;
  import grm_sched_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input conn_t                    cur_q     [NUM_PORTS][NUM_VCS],
    input conn_req_t                req_q     [NUM_PORTS][NUM_VCS],
    input ovc_owner_t               owner_q   [NUM_PORTS][NUM_VCS],
    input ovc_rsv_t                 rsv_q     [NUM_PORTS][NUM_VCS],
    input logic                     rsv_held_q[NUM_PORTS][NUM_VCS],
    input logic                     rsv_live  [NUM_PORTS][NUM_VCS],
    input logic       [NUM_VCS-1:0] ovc_req   [NUM_PORTS][NUM_VCS][NUM_PORTS]
);

  // ==========================================================================
  // Claims on every output VC
  // ==========================================================================
  logic err_two_owners;
  logic err_owner_missing;
  logic err_owner_unclaimed;
  logic err_next_without_cur;
  logic err_rsv_holder;
  logic err_shared_vn;

  always_comb begin
    int unsigned cur_claims  [NUM_PORTS][NUM_VCS];
    int unsigned next_claims [NUM_PORTS][NUM_VCS];
    logic        by_cur      [NUM_PORTS][NUM_VCS];
    logic        by_next     [NUM_PORTS][NUM_VCS];
    int unsigned holder_port;
    int unsigned holder_vc;

    err_two_owners       = 1'b0;
    err_owner_missing    = 1'b0;
    err_owner_unclaimed  = 1'b0;
    err_next_without_cur = 1'b0;
    err_rsv_holder       = 1'b0;
    err_shared_vn        = 1'b0;

    for (int q = 0; q < NUM_PORTS; q++) begin
      for (int w = 0; w < NUM_VCS; w++) begin
        cur_claims[q][w]  = 0;
        next_claims[q][w] = 0;
        by_cur[q][w]      = 1'b0;
        by_next[q][w]     = 1'b0;
      end
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        logic next_valid;
        next_valid = req_q[p][v].valid && req_q[p][v].granted;
        if (next_valid && !cur_q[p][v].valid) err_next_without_cur = 1'b1;

        for (int q = 0; q < NUM_PORTS; q++) begin
          int w;
          w = int'(cur_q[p][v].out_vc[q]);
          if (cur_q[p][v].valid && cur_q[p][v].branches[q]) begin
            cur_claims[q][w]++;
            if (!owner_q[q][w].valid || owner_q[q][w].port != PORT_W'(p) ||
                owner_q[q][w].vc != VC_W'(v)) begin
              err_owner_missing = 1'b1;
            end
            if (owner_q[q][w].port == PORT_W'(p) && owner_q[q][w].vc == VC_W'(v)) begin
              by_cur[q][w] = 1'b1;
            end
          end
          w = int'(req_q[p][v].out_vc[q]);
          if (next_valid && req_q[p][v].branches[q]) begin
            next_claims[q][w]++;
            if (!owner_q[q][w].valid || owner_q[q][w].port != PORT_W'(p) ||
                owner_q[q][w].vc != VC_W'(v)) begin
              err_owner_missing = 1'b1;
            end
            if (owner_q[q][w].port == PORT_W'(p) && owner_q[q][w].vc == VC_W'(v)) begin
              by_next[q][w] = 1'b1;
            end
          end
        end
      end
    end

    for (int q = 0; q < NUM_PORTS; q++) begin
      for (int w = 0; w < NUM_VCS; w++) begin
        if (cur_claims[q][w] > 1 || next_claims[q][w] > 1) err_two_owners = 1'b1;
        if (owner_q[q][w].valid) begin
          if (owner_q[q][w].shared ? !(by_cur[q][w] && by_next[q][w]) :
                                     !(by_cur[q][w] || by_next[q][w])) begin
            err_owner_unclaimed = 1'b1;
          end
        end
        holder_port = int'(rsv_q[q][w].port);
        holder_vc   = int'(rsv_q[q][w].vc);
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (!$onehot0(ovc_req[q][w][p])) err_shared_vn = 1'b1;
        end
        if (rsv_live[q][w]) begin
          if (holder_port >= NUM_PORTS || !rsv_held_q[holder_port][holder_vc] ||
              !req_q[holder_port][holder_vc].valid || req_q[holder_port][holder_vc].granted ||
              req_q[holder_port][holder_vc].mode != MODE_MCAST) begin
            err_rsv_holder = 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !err_two_owners)
  else $error("output VC claimed by two connections");
  a_owner_known :
  assert property (@(posedge clk) disable iff (!rst_n) !err_owner_missing)
  else $error("connection uses an output VC it does not own");
  a_owner_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) !err_owner_unclaimed)
  else $error("output VC owned without a connection that uses it");
  a_one_conn :
  assert property (@(posedge clk) disable iff (!rst_n) !err_next_without_cur)
  else $error("next connection prepared without a current one");
  a_one_vc_per_vn :
  assert property (@(posedge clk) disable iff (!rst_n) !err_shared_vn)
  else $error("two VCs of one port ask for the same output VC");
  a_rsv_holder :
  assert property (@(posedge clk) disable iff (!rst_n) !err_rsv_holder)
  else $error("reservation held by a VC with no waiting multicast");

endmodule
