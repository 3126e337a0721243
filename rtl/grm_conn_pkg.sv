// ============================================================================
// grm_conn_pkg.sv : connection allocator types
// ============================================================================

package grm_conn_pkg;

  import grm_pkg::*;

  // --------------------------------------------------------------------------
  // Output VC sets
  // --------------------------------------------------------------------------
  // One bit per output VC, indexed [port][vc]
  typedef logic [NUM_PORTS-1:0][NUM_VCS-1:0] ovc_set_t;

  // --------------------------------------------------------------------------
  // Request of one input VC
  // --------------------------------------------------------------------------
  // A looked-up packet waiting for its output VCs, granted and waiting for the
  // current packet to end, or doomed to be spilled once the current one ends.
  // lost marks a granted request that lost a branch to a port going down.
  typedef struct packed {
    logic                           valid;
    logic                           granted;
    logic                           doomed;
    logic                           lost;
    route_mode_e                    mode;
    logic [NUM_PORTS-1:0]           ports;
    logic [NUM_PORTS-1:0][VC_W-1:0] out_vc;
    logic [NUM_PORTS-1:0]           del_mask;
    logic [NUM_PORTS-1:0]           branches;
    logic [VN_W-1:0]                vn;
  } conn_pend_t;

  // --------------------------------------------------------------------------
  // Output VC ownership
  // --------------------------------------------------------------------------
  // The owner is the one input VC whose current or next connection names the
  // output VC. shared: both of them do. fresh: every connection on it was
  // looked up with the live tables, so the owner is the only VC of its port
  // in the output VC's VN.
  typedef struct packed {
    logic              valid;
    logic              shared;
    logic              fresh;
    logic [PORT_W-1:0] port;
  } ovc_state_t;

  // --------------------------------------------------------------------------
  // Set helpers
  // --------------------------------------------------------------------------
  function automatic logic [NUM_VCS-1:0] vc_onehot(logic [VC_W-1:0] vc);
    logic [NUM_VCS-1:0] set;
    for (int w = 0; w < NUM_VCS; w++) set[w] = vc == VC_W'(w);
    return set;
  endfunction

  function automatic logic [NUM_PORTS-1:0] port_onehot(logic [PORT_W-1:0] port);
    logic [NUM_PORTS-1:0] set;
    for (int q = 0; q < NUM_PORTS; q++) set[q] = port == PORT_W'(q);
    return set;
  endfunction

  function automatic ovc_set_t ovc_decode(logic [NUM_PORTS-1:0]           ports,
                                          logic [NUM_PORTS-1:0][VC_W-1:0] out_vc);
    ovc_set_t set;
    for (int q = 0; q < NUM_PORTS; q++) begin
      set[q] = ports[q] ? vc_onehot(out_vc[q]) : '0;
    end
    return set;
  endfunction

  // Ports a request asks for and whether it can no longer be routed: a
  // single branch to a down port is spilled, a multicast drops its down
  // branches and group adaptive routing skips down ports
  function automatic logic [NUM_PORTS-1:0] route_want(route_mode_e          mode,
                                                      logic [NUM_PORTS-1:0] ports,
                                                      logic [NUM_PORTS-1:0] port_up);
    unique case (mode)
      MODE_SINGLE:          return ports;
      MODE_MCAST, MODE_GAR: return ports & port_up;
      default:              return '0;
    endcase
  endfunction

  function automatic logic route_dead(route_mode_e          mode,
                                      logic [NUM_PORTS-1:0] ports,
                                      logic [NUM_PORTS-1:0] port_up);
    unique case (mode)
      MODE_SINGLE:          return ports == '0 || (ports & ~port_up) != '0;
      MODE_MCAST, MODE_GAR: return (ports & port_up) == '0;
      default:              return 1'b1;
    endcase
  endfunction

endpackage
