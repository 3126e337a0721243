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

  // --------------------------------------------------------------------------
  // Prefix terms of the arbiters
  // --------------------------------------------------------------------------
  // Bit i is set when a bit of the set below i is. For a one-hot pick this is
  // the round-robin mask of the requesters after it, built as a prefix OR so
  // that no borrow chain sits at the end of an arbitration.
  function automatic logic [NUM_PORTS-1:0] port_above(logic [NUM_PORTS-1:0] set);
    logic [NUM_PORTS-1:0] above;
    for (int q = 0; q < NUM_PORTS; q++) begin
      above[q] = (set & ((NUM_PORTS'(1) << q) - NUM_PORTS'(1))) != '0;
    end
    return above;
  endfunction

  function automatic logic [NUM_VCS-1:0] vc_above(logic [NUM_VCS-1:0] set);
    logic [NUM_VCS-1:0] above;
    for (int w = 0; w < NUM_VCS; w++) begin
      above[w] = (set & ((NUM_VCS'(1) << w) - NUM_VCS'(1))) != '0;
    end
    return above;
  endfunction

  function automatic logic [PORT_W-1:0] port_encode(logic [NUM_PORTS-1:0] onehot);
    logic [PORT_W-1:0] code;
    for (int b = 0; b < PORT_W; b++) begin
      logic [NUM_PORTS-1:0] with_bit;
      for (int q = 0; q < NUM_PORTS; q++) with_bit[q] = onehot[q] && ((q >> b) & 1) != 0;
      code[b] = with_bit != '0;
    end
    return code;
  endfunction

  // Ports a request asks for and whether it can no longer be routed: a
  // single branch to a down port is spilled, a multicast drops its down
  // branches and group adaptive routing skips down ports
  function automatic logic [NUM_PORTS-1:0] route_want(route_mode_e          mode,
                                                      logic [NUM_PORTS-1:0] ports,
                                                      logic [NUM_PORTS-1:0] port_up);
    logic single;
    logic multi;
    single = mode == MODE_SINGLE;
    multi  = mode == MODE_MCAST || mode == MODE_GAR;
    return ({NUM_PORTS{single}} & ports) | ({NUM_PORTS{multi}} & ports & port_up);
  endfunction

  function automatic logic route_dead(route_mode_e          mode,
                                      logic [NUM_PORTS-1:0] ports,
                                      logic [NUM_PORTS-1:0] port_up);
    logic single;
    logic multi;
    single = mode == MODE_SINGLE;
    multi  = mode == MODE_MCAST || mode == MODE_GAR;
    return (single && (ports == '0 || (ports & ~port_up) != '0)) ||
           (multi && (ports & port_up) == '0) || (!single && !multi);
  endfunction

endpackage
