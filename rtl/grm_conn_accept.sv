// ============================================================================
// grm_conn_accept.sv : hand-over and acceptance stage of the allocator
// ============================================================================

module grm_conn_accept
  import grm_pkg::*;
  import grm_sched_pkg::*;
  import grm_conn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_PORTS-1:0][NUM_VCS-1:0] xsch_conn_eep_full,

    input lookup_res_t [NUM_LOOKUPS-1:0]                             hdr_conn_result,
    input logic        [NUM_LOOKUPS-1:0]                             res_live,
    input logic        [NUM_LOOKUPS-1:0][NUM_PORTS-1:0]              res_want,
    input ovc_set_t    [NUM_LOOKUPS-1:0]                             res_route,
    input ovc_set_t    [NUM_LOOKUPS-1:0]                             res_ask,
    input logic        [  NUM_PORTS-1:0][  NUM_VCS-1:0]              pend_open,
    input ovc_state_t  [  NUM_PORTS-1:0][  NUM_VCS-1:0]              owner_q,
    input logic        [  NUM_PORTS-1:0][  NUM_VCS-1:0][NUM_PORTS-1:0] grant_s4,
    input conn_pend_t  [  NUM_PORTS-1:0][  NUM_VCS-1:0]              req_q,
    input logic        [  NUM_PORTS-1:0][  NUM_VCS-1:0]              held_q,
    input logic        [  NUM_PORTS-1:0][  NUM_VCS-1:0][NUM_PORTS-1:0] up_ports,

    output logic     [NUM_LOOKUPS-1:0]                             res_pass,
    output ovc_set_t [NUM_LOOKUPS-1:0]                             pass_set,
    output logic     [  NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] got,
    output logic     [  NUM_PORTS-1:0][NUM_VCS-1:0]                accept,
    output logic     [  NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] take_ports,
    output logic     [  NUM_PORTS-1:0][NUM_PORTS-1:0]              acc_take,
    output ovc_set_t [  NUM_PORTS-1:0]                             acc_set
);

  // ==========================================================================
  // Hand-over at the lookup result
  // ==========================================================================
  // A result whose output VCs are all held by its own input VC, with no other
  // input asking, takes them in the cycle it arrives. The matcher can then
  // start the packet right after its predecessor's tail, which the grant and
  // accept stages would make a cycle late. Group adaptive results go through
  // both stages, because a free port may come first after their pointer.
  //
  // The test is split so that the long terms come from registers. An output
  // VC is solo when its owner port is the only port with a waiting request
  // on it and it may take a new owner (its owed EEPs are below the limit),
  // and the results then only add their port match and the asks of the
  // other results. A reservation is held by a waiting request, so it needs no term
  // of its own.
  //
  // The other ports' waiting requests are taken from the request registers
  // without the port state, so a request whose branch is down still counts.
  // This only holds back a hand-over to the grant and accept stages.
  ovc_set_t solo;

  for (genvar q = 0; q < NUM_PORTS; q++) begin : g_solo_port
    for (genvar w = 0; w < NUM_VCS; w++) begin : g_solo_vc
      logic [NUM_PORTS-1:0][NUM_VCS-1:0] others;
      logic                              handable;

      for (genvar p = 0; p < NUM_PORTS; p++) begin : g_in
        for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
          assign others[p][v] = &{pend_open[p][v], req_q[p][v].ports[q],
                                  req_q[p][v].out_vc[q] == VC_W'(w),
                                  owner_q[q][w].port != PORT_W'(p)};
        end
      end

      assign handable   = &{owner_q[q][w].valid, !owner_q[q][w].shared, owner_q[q][w].fresh,
                            !xsch_conn_eep_full[q][w]};
      assign solo[q][w] = handable && others == '0;
    end
  end

  for (genvar k = 0; k < NUM_LOOKUPS; k++) begin : g_pass
    logic [NUM_PORTS-1:0] own;
    logic [NUM_PORTS-1:0] crossed;

    always_comb begin
      for (int q = 0; q < NUM_PORTS; q++) begin
        logic [VC_W-1:0] w;
        w          = hdr_conn_result[k].out_vc[q];
        crossed[q] = 1'b0;
        for (int j = 0; j < NUM_LOOKUPS; j++) begin
          if (j != k) begin
            crossed[q] |= res_live[j] && res_route[j][q][w] &&
                          hdr_conn_result[j].in_port != hdr_conn_result[k].in_port;
          end
        end
        own[q] = solo[q][w] &&
                 (owner_q[q][w].port == hdr_conn_result[k].in_port && !crossed[q]);
      end
    end

    assign res_pass[k] = res_live[k] && hdr_conn_result[k].mode != MODE_GAR &&
                         &(~res_want[k] | own);
    assign pass_set[k] = res_pass[k] ? res_ask[k] : '0;
  end

  // ==========================================================================
  // Acceptance (s4)
  // ==========================================================================
  // The grant register holds only grants whose output VC is still free, or
  // still held alone by the asking port's VC, after the takes of the cycle
  // before. A grant is dropped while the output VC owes too many EEPs for
  // another close.
  ovc_set_t [NUM_PORTS-1:0] grant_ok;

  always_comb begin
    for (int q = 0; q < NUM_PORTS; q++) begin
      for (int w = 0; w < NUM_VCS; w++) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          grant_ok[p][q][w] = grant_s4[q][w][p] && !xsch_conn_eep_full[q][w];
        end
      end
    end
  end

  // Per input VC, all in parallel ahead of the choice of one VC per port
  logic     [NUM_PORTS-1:0][NUM_VCS-1:0]                ready;
  ovc_set_t [NUM_PORTS-1:0][NUM_VCS-1:0]                take_set;
  logic     [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] gar_pick;
  logic     [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] gar_prio_q;
  logic     [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_PORTS-1:0] gar_prio_d;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_vc_port
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      logic [NUM_PORTS-1:0] granted;

      for (genvar q = 0; q < NUM_PORTS; q++) begin : g_got
        assign granted[q] = grant_ok[p][q][req_q[p][v].out_vc[q]];
      end

      // A multicast takes all of its ports that are up, and the others one
      assign got[p][v] = up_ports[p][v] & granted;

      assign ready[p][v] = (req_q[p][v].mode == MODE_MCAST) ?
                           up_ports[p][v] != '0 && &(granted | ~up_ports[p][v]) :
                           got[p][v] != '0;

      assign gar_pick[p][v]   = port_pick(got[p][v], gar_prio_q[p][v]);
      assign take_ports[p][v] = (req_q[p][v].mode == MODE_GAR) ? gar_pick[p][v] : up_ports[p][v];
      assign take_set[p][v]   = ovc_decode(take_ports[p][v], req_q[p][v].out_vc);
    end
  end

  // One VC of a port accepts per cycle, a reservation holder first and the
  // others in turn
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] acc_prio_q;
  logic [NUM_PORTS-1:0][NUM_VCS-1:0] acc_prio_d;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_acc
    logic [3*NUM_VCS-1:0] ranked;
    logic [3*NUM_VCS-1:0] seen;
    logic [3*NUM_VCS-1:0] first;
    logic                 acc_any;

    // One priority chain: holders, then the VCs after the pointer, then all
    always_comb begin
      ranked = {ready[p], ready[p] & acc_prio_q[p], ready[p] & held_q[p]};
      seen   = ranked;
      for (int step = 1; step < 3 * NUM_VCS; step = step * 2) begin
        seen = seen | (seen << step);
      end
      first = ranked & ~(seen << 1);
    end

    assign accept[p] = first[NUM_VCS-1:0] | first[2*NUM_VCS-1:NUM_VCS] |
                       first[3*NUM_VCS-1:2*NUM_VCS];
    assign acc_any   = ready[p] != '0;

    assign acc_prio_d[p] = acc_any ? vc_above(accept[p]) : acc_prio_q[p];

    // Ports and output VCs of the accepted VC
    for (genvar q = 0; q < NUM_PORTS; q++) begin : g_take
      logic [NUM_VCS-1:0] take_by_vc;
      for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
        assign take_by_vc[v] = take_ports[p][v][q];
      end
      assign acc_take[p][q] = |(accept[p] & take_by_vc);

      for (genvar w = 0; w < NUM_VCS; w++) begin : g_out_vc
        logic [NUM_VCS-1:0] set_by_vc;
        for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
          assign set_by_vc[v] = take_set[p][v][q][w];
        end
        assign acc_set[p][q][w] = |(accept[p] & set_by_vc);
      end
    end

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_gar
      assign gar_prio_d[p][v] = (accept[p][v] && req_q[p][v].mode == MODE_GAR) ?
                                port_above(gar_pick[p][v]) : gar_prio_q[p][v];
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_prio_q <= '0;
      gar_prio_q <= '0;
    end else begin
      acc_prio_q <= acc_prio_d;
      gar_prio_q <= gar_prio_d;
    end
  end

endmodule
