// ============================================================================
// grm_conn_req.sv : lookup results and request gather of the allocator
// ============================================================================

module grm_conn_req
  import grm_pkg::*;
  import grm_sched_pkg::*;
  import grm_conn_pkg::*;
(
    input lookup_res_t [NUM_LOOKUPS-1:0]               hdr_conn_result,
    input logic        [COMMIT_CNT_W-1:0]              cfg_conn_commit_cnt,
    input logic        [   NUM_PORTS-1:0]              port_up,
    input logic        [   NUM_PORTS-1:0]              commit_now,
    input logic        [   NUM_PORTS-1:0]              pend_stop,
    input logic        [   NUM_PORTS-1:0]              ibuf_conn_flush,
    input conn_pend_t  [   NUM_PORTS-1:0][NUM_VCS-1:0] req_q,
    input logic        [   NUM_PORTS-1:0][NUM_VCS-1:0] held_q,

    // Lookup results
    output logic     [NUM_LOOKUPS-1:0][NUM_PORTS-1:0][NUM_VCS-1:0] res_hit,
    output logic     [NUM_LOOKUPS-1:0]                             res_take,
    output logic     [NUM_LOOKUPS-1:0]                             res_live,
    output logic     [NUM_LOOKUPS-1:0]                             res_doom,
    output logic     [NUM_LOOKUPS-1:0]                             res_redo,
    output logic     [NUM_LOOKUPS-1:0][NUM_PORTS-1:0]              res_want,
    output ovc_set_t [NUM_LOOKUPS-1:0]                             res_route,
    output ovc_set_t [NUM_LOOKUPS-1:0]                             res_ask,

    // Waiting requests
    output logic [NUM_PORTS-1:0][NUM_VCS-1:0]                pending,
    output logic [NUM_PORTS-1:0][NUM_VCS-1:0]                pend_open,
    output logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] up_ports,
    output logic [NUM_PORTS-1:0][NUM_VCS-1:0]                pend_drop,
    output logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] want,
    output logic [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] asking,

    // Requests per input port, [input port][output port][output VC]
    output ovc_set_t [NUM_PORTS-1:0] port_ask_s3,
    output ovc_set_t [NUM_PORTS-1:0] port_rsv_s3
);

  // ==========================================================================
  // Lookup results
  // ==========================================================================
  // Each result is judged once and then steered to its input VC. A result of
  // a flushed port is dropped without a repeat, because the buffer rebuilds
  // its lookups after the flush.
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] req_valid;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_req_port
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_req_vc
      assign req_valid[p][v] = req_q[p][v].valid;
    end
  end

  for (genvar k = 0; k < NUM_LOOKUPS; k++) begin : g_result
    // verilator lint_off UNUSEDSIGNAL
    lookup_res_t res;
    // verilator lint_on UNUSEDSIGNAL
    logic        stale;
    logic        busy;
    logic        flushed;
    logic        ok;
    logic        failed;
    logic        dead;

    assign res = hdr_conn_result[k];

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_hit_port
      for (genvar v = 0; v < NUM_VCS; v++) begin : g_hit_vc
        assign res_hit[k][p][v] = res.valid && res.in_port == PORT_W'(p) &&
                                  res.in_vc == VC_W'(v);
      end
    end

    assign stale   = res.commit_tag != cfg_conn_commit_cnt;
    assign busy    = req_valid[res.in_port][res.in_vc];
    assign flushed = ibuf_conn_flush[res.in_port];
    assign ok      = res.valid && !stale && !busy && !flushed;
    assign failed  = res.err != LKERR_NONE;
    assign dead    = route_dead(res.mode, res.ports, port_up);

    assign res_want[k]  = route_want(res.mode, res.ports, port_up);
    assign res_take[k]  = ok && !failed;
    assign res_live[k]  = ok && !failed && !dead;
    assign res_doom[k]  = ok && (failed || dead);
    assign res_redo[k]  = res.valid && (stale || busy) && !flushed;
    assign res_route[k] = ovc_decode(res_want[k], res.out_vc);
    assign res_ask[k]   = res_live[k] ? res_route[k] : '0;
  end

  // ==========================================================================
  // Waiting requests (s3)
  // ==========================================================================
  // A waiting single-mode request names exactly one port, because the
  // lookup fails every other single route. A waiting request therefore asks
  // for its ports that are up, which needs no test of the whole port set.
  //
  // A port whose waiting requests are dropped in this cycle (pend_stop) or
  // that sees a commit asks for nothing. A dead request is not doomed in the
  // cycle a commit is seen, because its repeated lookup may find a live
  // route.
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] pend_live;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        logic dead;
        dead            = route_dead(req_q[p][v].mode, req_q[p][v].ports, port_up);
        pending[p][v]   = req_q[p][v].valid && !req_q[p][v].granted && !req_q[p][v].doomed;
        pend_open[p][v] = &{req_q[p][v].valid, !req_q[p][v].granted, !req_q[p][v].doomed,
                            !pend_stop[p], !commit_now[p], req_q[p][v].mode != MODE_RSVD};
        pend_live[p][v] = pend_open[p][v] && !dead;
        pend_drop[p][v] = pend_open[p][v] && dead;
        want[p][v]      = route_want(req_q[p][v].mode, req_q[p][v].ports, port_up);
        asking[p][v]    = pend_live[p][v] ? want[p][v] : '0;
        up_ports[p][v]  = pend_open[p][v] ? req_q[p][v].ports & port_up : '0;
      end
    end
  end

  // ==========================================================================
  // Request gather
  // ==========================================================================
  // The VN map gives a VN at most one VC per port, so at most one VC of a
  // port asks for an output VC
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_ask_port
    for (genvar q = 0; q < NUM_PORTS; q++) begin : g_ask_out
      for (genvar w = 0; w < NUM_VCS; w++) begin : g_ask
        logic [NUM_VCS-1:0]     ask_by_vc;
        logic [NUM_LOOKUPS-1:0] ask_by_res;
        for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
          assign ask_by_vc[v] = up_ports[p][v][q] && req_q[p][v].out_vc[q] == VC_W'(w);
        end
        for (genvar k = 0; k < NUM_LOOKUPS; k++) begin : g_res
          assign ask_by_res[k] = res_ask[k][q][w] &&
                                 hdr_conn_result[k].in_port == PORT_W'(p);
        end
        assign port_ask_s3[p][q][w]  = |ask_by_vc || |ask_by_res;
        assign port_rsv_s3[p][q][w]  = |(ask_by_vc & held_q[p]);
      end
    end
  end

endmodule
