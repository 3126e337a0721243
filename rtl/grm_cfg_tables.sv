// ============================================================================
// grm_cfg_tables.sv : shadow and live configuration tables
// ============================================================================

module grm_cfg_tables
  import grm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Entry access, word address bits of the APB map
    input  logic        sel_port_ctrl,
    input  logic        sel_timeout,
    input  logic        sel_bcast,
    input  logic        sel_vn_map,
    input  logic        sel_route,
    input  logic        sel_vn_inv,
    input  logic [11:2] word_addr,
    input  logic [31:0] write_data,
    input  logic        write_en,
    input  logic        commit,
    output logic [31:0] read_data,
    output logic        vn_map_conflict,
    output logic        value_illegal,
    output logic        dirty_any,

    // Live tables
    output vn_entry_t      [    NUM_PORTS-1:0][NUM_VCS-1:0] cfg_vn_table,
    output vn_inv_entry_t  [    NUM_PORTS-1:0][NUM_VNS-1:0] cfg_vn_inv,
    output route_entry_t   [NUM_LOG_ADDRS-1:0]              cfg_route,
    output timeout_entry_t [    NUM_PORTS-1:0]              cfg_timeout,
    output port_ctrl_t     [    NUM_PORTS-1:0]              cfg_port_ctrl,
    output bcast_entry_t   [ NUM_BC_CHANS-1:0]              cfg_bcast
);

  localparam int unsigned MAX_SHARE = 112;

  // ==========================================================================
  // Register layouts and parity
  // ==========================================================================
  // Each layout reads only its own fields: unlisted register bits are ignored
  // on write and the shadow parity bit is never read out.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic vn_entry_t vn_from_word(logic [31:0] word);
    vn_entry_t entry;
    entry       = '0;
    entry.valid = word[8];
    entry.vn    = word[VN_W-1:0];
    return entry;
  endfunction

  function automatic logic [31:0] vn_to_word(vn_entry_t entry);
    logic [31:0] word;
    word           = '0;
    word[8]        = entry.valid;
    word[VN_W-1:0] = entry.vn;
    return word;
  endfunction

  function automatic logic [31:0] vn_inv_to_word(vn_inv_entry_t entry);
    logic [31:0] word;
    word           = '0;
    word[8]        = entry.valid;
    word[VC_W-1:0] = entry.vc;
    return word;
  endfunction

  function automatic route_entry_t route_from_word(logic [31:0] word);
    route_entry_t entry;
    entry          = '0;
    entry.ports    = word[NUM_PORTS-1:0];
    entry.mode     = route_mode_e'(word[13:12]);
    entry.del_mask = word[16+:NUM_PORTS];
    return entry;
  endfunction

  function automatic logic [31:0] route_to_word(route_entry_t entry);
    logic [31:0] word;
    word                = '0;
    word[NUM_PORTS-1:0] = entry.ports;
    word[13:12]         = entry.mode;
    word[16+:NUM_PORTS] = entry.del_mask;
    return word;
  endfunction

  function automatic port_ctrl_t port_ctrl_from_word(logic [31:0] word);
    port_ctrl_t entry;
    entry.enable      = word[0];
    entry.share_limit = word[8+:SHARE_W];
    return entry;
  endfunction

  function automatic logic [31:0] port_ctrl_to_word(port_ctrl_t entry);
    logic [31:0] word;
    word             = '0;
    word[0]          = entry.enable;
    word[8+:SHARE_W] = entry.share_limit;
    return word;
  endfunction

  function automatic bcast_entry_t bcast_from_word(logic [31:0] word);
    bcast_entry_t entry;
    entry.enable    = word[0];
    entry.rate      = word[8+:BC_RATE_W];
    entry.port_mask = word[16+:NUM_PORTS];
    return entry;
  endfunction

  function automatic logic [31:0] bcast_to_word(bcast_entry_t entry);
    logic [31:0] word;
    word                = '0;
    word[0]             = entry.enable;
    word[8+:BC_RATE_W]  = entry.rate;
    word[16+:NUM_PORTS] = entry.port_mask;
    return word;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Even parity: the parity bit makes the whole entry XOR to zero
  function automatic vn_entry_t vn_with_parity(vn_entry_t entry);
    vn_entry_t result;
    result        = entry;
    result.parity = 1'b0;
    result.parity = ^result;
    return result;
  endfunction

  function automatic vn_inv_entry_t vn_inv_with_parity(vn_inv_entry_t entry);
    vn_inv_entry_t result;
    result        = entry;
    result.parity = 1'b0;
    result.parity = ^result;
    return result;
  endfunction

  function automatic route_entry_t route_with_parity(route_entry_t entry);
    route_entry_t result;
    result        = entry;
    result.parity = 1'b0;
    result.parity = ^result;
    return result;
  endfunction

  // VC v of every port sits in VN v after reset
  function automatic vn_entry_t vn_reset(logic [VC_W-1:0] vc);
    vn_entry_t entry;
    entry       = '0;
    entry.valid = 1'b1;
    entry.vn    = VN_W'(vc);
    return entry;
  endfunction

  function automatic vn_inv_entry_t vn_inv_reset(int unsigned vn);
    vn_inv_entry_t entry;
    entry = '0;
    if (vn < NUM_VCS) begin
      entry.valid = 1'b1;
      entry.vc    = VC_W'(vn);
    end
    return entry;
  endfunction

  // ==========================================================================
  // Entry selection
  // ==========================================================================
  logic [4:0] port_ctrl_port;
  logic [4:0] timeout_port;
  logic       timeout_sink;
  logic [6:0] bcast_chan;
  logic [4:0] vn_port;
  logic [2:0] vn_vc;
  logic [7:0] route_addr;
  logic [3:0] vn_inv_port;
  logic [5:0] vn_inv_vn;

  assign port_ctrl_port = word_addr[6:2];
  assign timeout_port   = word_addr[7:3];
  assign timeout_sink   = word_addr[2];
  assign bcast_chan     = word_addr[8:2];
  assign vn_port        = word_addr[9:5];
  assign vn_vc          = word_addr[4:2];
  assign route_addr     = word_addr[9:2];
  assign vn_inv_port    = word_addr[11:8];
  assign vn_inv_vn      = word_addr[7:2];

  logic write_port_ctrl;
  logic write_timeout;
  logic write_bcast;
  logic write_vn;
  logic write_route;

  assign write_port_ctrl = write_en && sel_port_ctrl;
  assign write_timeout   = write_en && sel_timeout;
  assign write_bcast     = write_en && sel_bcast;
  assign write_vn        = write_en && sel_vn_map;
  assign write_route     = write_en && sel_route;

  // ==========================================================================
  // Shadow tables and dirty bits
  // ==========================================================================
  vn_entry_t      [                 NUM_PORTS-1:0][NUM_VCS-1:0] shadow_vn;
  vn_inv_entry_t  [                 NUM_PORTS-1:0][NUM_VNS-1:0] shadow_vn_inv;
  route_entry_t   [NUM_LOG_ADDRS-1:FIRST_LOG_ADDR]              shadow_route;
  timeout_entry_t [                 NUM_PORTS-1:0]              shadow_timeout;
  port_ctrl_t     [                 NUM_PORTS-1:0]              shadow_port_ctrl;
  bcast_entry_t   [              NUM_BC_CHANS-1:0]              shadow_bcast;

  logic           [                 NUM_PORTS-1:0][NUM_VCS-1:0] dirty_vn;
  logic           [                 NUM_PORTS-1:0][NUM_VNS-1:0] dirty_vn_inv;
  logic           [NUM_LOG_ADDRS-1:FIRST_LOG_ADDR]              dirty_route;
  logic           [                 NUM_PORTS-1:0]              dirty_src_stall;
  logic           [                 NUM_PORTS-1:0]              dirty_sink_stall;
  logic           [                 NUM_PORTS-1:0]              dirty_port_ctrl;
  logic           [              NUM_BC_CHANS-1:0]              dirty_bcast;

  assign dirty_any = |{dirty_vn, dirty_vn_inv, dirty_route, dirty_src_stall, dirty_sink_stall,
                       dirty_port_ctrl, dirty_bcast};

  // VN_MAP check against the addressed port's row
  vn_entry_t [NUM_VCS-1:0] vn_row;
  logic                    old_valid;
  logic      [   VN_W-1:0] old_vn;
  vn_entry_t               vn_new;

  assign vn_new = vn_from_word(write_data);

  always_comb begin
    vn_row = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (vn_port == 5'(p)) vn_row = shadow_vn[p];
    end

    old_valid       = 1'b0;
    old_vn          = '0;
    vn_map_conflict = 1'b0;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (vn_vc == 3'(v)) begin
        old_valid = vn_row[v].valid;
        old_vn    = vn_row[v].vn;
      end else if (vn_new.valid && vn_row[v].valid && vn_row[v].vn == vn_new.vn) begin
        vn_map_conflict = sel_vn_map;
      end
    end
  end

  // ROUTE and PORT_CTRL legality
  route_entry_t route_new;
  port_ctrl_t   port_ctrl_new;
  logic         route_many_ports;
  logic         route_illegal;
  logic         share_illegal;

  assign route_new = route_from_word(write_data);
  assign port_ctrl_new = port_ctrl_from_word(write_data);

  assign route_many_ports = |(route_new.ports & (route_new.ports - 1'b1));
  assign route_illegal = (route_new.mode == MODE_RSVD) ||
                         (route_new.mode == MODE_SINGLE && route_many_ports) ||
                         |(route_new.del_mask & ~route_new.ports);
  assign share_illegal = 32'(port_ctrl_new.share_limit) > MAX_SHARE;
  assign value_illegal = (sel_route && route_illegal) || (sel_port_ctrl && share_illegal);

  // VN table and its inverse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          shadow_vn[p][v] <= vn_reset(VC_W'(v));
        end
      end
    end else if (write_vn) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          if (vn_port == 5'(p) && vn_vc == 3'(v)) shadow_vn[p][v] <= vn_new;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_vn <= '0;
    end else if (commit || write_vn) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          if (commit) dirty_vn[p][v] <= 1'b0;
          else if (vn_port == 5'(p) && vn_vc == 3'(v)) dirty_vn[p][v] <= 1'b1;
        end
      end
    end
  end

  // The new mapping is applied after the old one is cleared, so rewriting
  // an entry with its current value leaves the inverse entry valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int n = 0; n < NUM_VNS; n++) begin
          shadow_vn_inv[p][n] <= vn_inv_reset(n);
        end
      end
    end else if (write_vn) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int n = 0; n < NUM_VNS; n++) begin
          if (vn_port == 5'(p)) begin
            if (old_valid && old_vn == VN_W'(n)) shadow_vn_inv[p][n] <= '0;
            if (vn_new.valid && vn_new.vn == VN_W'(n)) begin
              shadow_vn_inv[p][n].parity <= 1'b0;
              shadow_vn_inv[p][n].valid  <= 1'b1;
              shadow_vn_inv[p][n].vc     <= VC_W'(vn_vc);
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_vn_inv <= '0;
    end else if (commit || write_vn) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int n = 0; n < NUM_VNS; n++) begin
          if (commit) begin
            dirty_vn_inv[p][n] <= 1'b0;
          end else if (vn_port == 5'(p) &&
                       ((old_valid && old_vn == VN_W'(n)) ||
                        (vn_new.valid && vn_new.vn == VN_W'(n)))) begin
            dirty_vn_inv[p][n] <= 1'b1;
          end
        end
      end
    end
  end

  // Routing table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_route <= '0;
    end else if (write_route) begin
      for (int a = FIRST_LOG_ADDR; a < NUM_LOG_ADDRS; a++) begin
        if (route_addr == 8'(a)) shadow_route[a] <= route_new;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_route <= '0;
    end else if (commit || write_route) begin
      for (int a = FIRST_LOG_ADDR; a < NUM_LOG_ADDRS; a++) begin
        if (commit) dirty_route[a] <= 1'b0;
        else if (route_addr == 8'(a)) dirty_route[a] <= 1'b1;
      end
    end
  end

  // Timeouts, port control and broadcast channels
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_timeout <= '0;
    end else if (write_timeout) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (timeout_port == 5'(p)) begin
          if (timeout_sink) shadow_timeout[p].sink_stall <= write_data[TIMEOUT_W-1:0];
          else shadow_timeout[p].src_stall <= write_data[TIMEOUT_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_src_stall  <= '0;
      dirty_sink_stall <= '0;
    end else if (commit || write_timeout) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (commit) begin
          dirty_src_stall[p]  <= 1'b0;
          dirty_sink_stall[p] <= 1'b0;
        end else if (timeout_port == 5'(p)) begin
          if (timeout_sink) dirty_sink_stall[p] <= 1'b1;
          else dirty_src_stall[p] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        shadow_port_ctrl[p].enable      <= 1'b1;
        shadow_port_ctrl[p].share_limit <= SHARE_W'(MAX_SHARE);
      end
    end else if (write_port_ctrl) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (port_ctrl_port == 5'(p)) shadow_port_ctrl[p] <= port_ctrl_new;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_port_ctrl <= '0;
    end else if (commit || write_port_ctrl) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (commit) dirty_port_ctrl[p] <= 1'b0;
        else if (port_ctrl_port == 5'(p)) dirty_port_ctrl[p] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_bcast <= '0;
    end else if (write_bcast) begin
      for (int c = 0; c < NUM_BC_CHANS; c++) begin
        if (bcast_chan == 7'(c)) shadow_bcast[c] <= bcast_from_word(write_data);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_bcast <= '0;
    end else if (commit || write_bcast) begin
      for (int c = 0; c < NUM_BC_CHANS; c++) begin
        if (commit) dirty_bcast[c] <= 1'b0;
        else if (bcast_chan == 7'(c)) dirty_bcast[c] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Shadow read
  // ==========================================================================
  always_comb begin
    read_data = '0;

    for (int p = 0; p < NUM_PORTS; p++) begin
      if (sel_port_ctrl && port_ctrl_port == 5'(p)) begin
        read_data = port_ctrl_to_word(shadow_port_ctrl[p]);
      end
      if (sel_timeout && timeout_port == 5'(p)) begin
        read_data = timeout_sink ? 32'(shadow_timeout[p].sink_stall) :
                                   32'(shadow_timeout[p].src_stall);
      end
    end

    for (int c = 0; c < NUM_BC_CHANS; c++) begin
      if (sel_bcast && bcast_chan == 7'(c)) read_data = bcast_to_word(shadow_bcast[c]);
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (sel_vn_map && vn_port == 5'(p) && vn_vc == 3'(v)) begin
          read_data = vn_to_word(shadow_vn[p][v]);
        end
      end
    end

    for (int a = FIRST_LOG_ADDR; a < NUM_LOG_ADDRS; a++) begin
      if (sel_route && route_addr == 8'(a)) read_data = route_to_word(shadow_route[a]);
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int n = 0; n < NUM_VNS; n++) begin
        if (sel_vn_inv && vn_inv_port == 4'(p) && vn_inv_vn == 6'(n)) begin
          read_data = vn_inv_to_word(shadow_vn_inv[p][n]);
        end
      end
    end
  end

  // ==========================================================================
  // Live tables, loaded from dirty shadow entries on commit
  // ==========================================================================
  vn_entry_t      [                 NUM_PORTS-1:0][NUM_VCS-1:0] live_vn;
  vn_inv_entry_t  [                 NUM_PORTS-1:0][NUM_VNS-1:0] live_vn_inv;
  route_entry_t   [NUM_LOG_ADDRS-1:FIRST_LOG_ADDR]              live_route;
  timeout_entry_t [                 NUM_PORTS-1:0]              live_timeout;
  port_ctrl_t     [                 NUM_PORTS-1:0]              live_port_ctrl;
  bcast_entry_t   [              NUM_BC_CHANS-1:0]              live_bcast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          live_vn[p][v] <= vn_with_parity(vn_reset(VC_W'(v)));
        end
      end
    end else if (commit) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          if (dirty_vn[p][v]) live_vn[p][v] <= vn_with_parity(shadow_vn[p][v]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int n = 0; n < NUM_VNS; n++) begin
          live_vn_inv[p][n] <= vn_inv_with_parity(vn_inv_reset(n));
        end
      end
    end else if (commit) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int n = 0; n < NUM_VNS; n++) begin
          if (dirty_vn_inv[p][n]) live_vn_inv[p][n] <= vn_inv_with_parity(shadow_vn_inv[p][n]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_route <= '0;
    end else if (commit) begin
      for (int a = FIRST_LOG_ADDR; a < NUM_LOG_ADDRS; a++) begin
        if (dirty_route[a]) live_route[a] <= route_with_parity(shadow_route[a]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_timeout <= '0;
    end else if (commit) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (dirty_src_stall[p]) live_timeout[p].src_stall <= shadow_timeout[p].src_stall;
        if (dirty_sink_stall[p]) live_timeout[p].sink_stall <= shadow_timeout[p].sink_stall;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        live_port_ctrl[p].enable      <= 1'b1;
        live_port_ctrl[p].share_limit <= SHARE_W'(MAX_SHARE);
      end
    end else if (commit) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (dirty_port_ctrl[p]) live_port_ctrl[p] <= shadow_port_ctrl[p];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_bcast <= '0;
    end else if (commit) begin
      for (int c = 0; c < NUM_BC_CHANS; c++) begin
        if (dirty_bcast[c]) live_bcast[c] <= shadow_bcast[c];
      end
    end
  end

  // Path and invalid addresses have no routing entry
  assign cfg_vn_table                              = live_vn;
  assign cfg_vn_inv                                = live_vn_inv;
  assign cfg_route[FIRST_LOG_ADDR-1:0]             = '0;
  assign cfg_route[NUM_LOG_ADDRS-1:FIRST_LOG_ADDR] = live_route;
  assign cfg_timeout                               = live_timeout;
  assign cfg_port_ctrl                             = live_port_ctrl;
  assign cfg_bcast                                 = live_bcast;

endmodule
