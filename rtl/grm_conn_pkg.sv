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
  // Set helpers
  // --------------------------------------------------------------------------
  function automatic ovc_set_t ovc_decode(logic [NUM_PORTS-1:0]           ports,
                                          logic [NUM_PORTS-1:0][VC_W-1:0] out_vc);
    ovc_set_t set;
    for (int q = 0; q < NUM_PORTS; q++) begin
      set[q] = ports[q] ? NUM_VCS'(1) << out_vc[q] : '0;
    end
    return set;
  endfunction

  function automatic logic [NUM_PORTS-1:0] ovc_ports(ovc_set_t set);
    logic [NUM_PORTS-1:0] ports;
    for (int q = 0; q < NUM_PORTS; q++) begin
      ports[q] = |set[q];
    end
    return ports;
  endfunction

  function automatic ovc_set_t ovc_expand(logic [NUM_PORTS-1:0] ports);
    ovc_set_t set;
    for (int q = 0; q < NUM_PORTS; q++) begin
      set[q] = {NUM_VCS{ports[q]}};
    end
    return set;
  endfunction

endpackage
