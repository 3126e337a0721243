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

    // Scrubber result
    output logic        scrub_error,
    output logic [31:0] scrub_info,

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

  // Even parity over the fields of an entry, which sit below its parity bit
  localparam int unsigned ENTRY_MAX_W = 64;
  localparam int unsigned VN_ENTRY_W = $bits(vn_entry_t);
  localparam int unsigned VN_INV_W = $bits(vn_inv_entry_t);
  localparam int unsigned ROUTE_W = $bits(route_entry_t);

  typedef logic [ENTRY_MAX_W-1:0] entry_bits_t;

  function automatic logic parity_of(entry_bits_t entry, int unsigned width);
    return ^(entry & ((entry_bits_t'(1) << (width - 1)) - 1'b1));
  endfunction

  // VC v of every port sits in VN v after reset
  function automatic vn_entry_t vn_reset(logic [VC_W-1:0] vc);
    vn_entry_t entry;
    entry        = '0;
    entry.valid  = 1'b1;
    entry.vn     = VN_W'(vc);
    entry.parity = parity_of(entry_bits_t'(entry), VN_ENTRY_W);
    return entry;
  endfunction

  function automatic vn_inv_entry_t vn_inv_reset(int unsigned vn);
    vn_inv_entry_t entry;
    entry = '0;
    if (vn < NUM_VCS) begin
      entry.valid = 1'b1;
      entry.vc    = VC_W'(vn);
    end
    entry.parity = parity_of(entry_bits_t'(entry), VN_INV_W);
    return entry;
  endfunction

  function automatic port_ctrl_live_t port_ctrl_reset();
    port_ctrl_live_t entry;
    entry.ctrl.enable      = 1'b1;
    entry.ctrl.share_limit = SHARE_W'(MAX_SHARE);
    entry.parity           = ^entry.ctrl;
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
  // Scrubber
  // ==========================================================================
  vn_entry_t       [                 NUM_PORTS-1:0][NUM_VCS-1:0] live_vn;
  vn_inv_entry_t   [                 NUM_PORTS-1:0][NUM_VNS-1:0] live_vn_inv;
  route_entry_t    [NUM_LOG_ADDRS-1:FIRST_LOG_ADDR]              live_route;
  timeout_live_t   [                 NUM_PORTS-1:0]              live_timeout;
  port_ctrl_live_t [                 NUM_PORTS-1:0]              live_port_ctrl;
  bcast_live_t     [              NUM_BC_CHANS-1:0]              live_bcast;

  logic                                                          fix_valid;
  logic            [                APB_ADDR_W-1:0]              fix_addr;
  logic                                                          fix_clear;

  grm_cfg_scrub u_scrub (
      .clk             (clk),
      .rst_n           (rst_n),
      .live_vn         (live_vn),
      .live_vn_inv     (live_vn_inv),
      .live_route      (live_route),
      .live_timeout    (live_timeout),
      .live_port_ctrl  (live_port_ctrl),
      .live_bcast      (live_bcast),
      .dirty_vn        (dirty_vn),
      .dirty_vn_inv    (dirty_vn_inv),
      .dirty_route     (dirty_route),
      .dirty_src_stall (dirty_src_stall),
      .dirty_sink_stall(dirty_sink_stall),
      .dirty_port_ctrl (dirty_port_ctrl),
      .dirty_bcast     (dirty_bcast),
      .commit          (commit),
      .scrub_fix_valid (fix_valid),
      .scrub_fix_addr  (fix_addr),
      .scrub_fix_clear (fix_clear),
      .scrub_info      (scrub_info)
  );

  assign scrub_error = fix_valid;

  // Entries sit at word addresses
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fix_bits;
  assign unused_fix_bits = ^fix_addr[1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // Entry named by the repair, decoded like a register address
  logic fix_port_ctrl;
  logic fix_timeout;
  logic fix_bcast;
  logic fix_vn;
  logic fix_route;
  logic fix_vn_inv;

  assign fix_port_ctrl = fix_valid && fix_addr[15:7] == WIN_PORT_CTRL[15:7];
  assign fix_timeout   = fix_valid && fix_addr[15:8] == WIN_TIMEOUT[15:8];
  assign fix_bcast     = fix_valid && fix_addr[15:9] == WIN_BCAST[15:9];
  assign fix_vn        = fix_valid && fix_addr[15:10] == WIN_VN_MAP[15:10];
  assign fix_route     = fix_valid && fix_addr[15:10] == WIN_ROUTE[15:10];
  assign fix_vn_inv    = fix_valid && fix_addr[15:12] == WIN_VN_INV[15:12];

  // ==========================================================================
  // Shadow entries with parity, as loaded into the live tables
  // ==========================================================================
  vn_entry_t       [                 NUM_PORTS-1:0][NUM_VCS-1:0] sealed_vn;
  vn_inv_entry_t   [                 NUM_PORTS-1:0][NUM_VNS-1:0] sealed_vn_inv;
  route_entry_t    [NUM_LOG_ADDRS-1:FIRST_LOG_ADDR]              sealed_route;
  timeout_live_t   [                 NUM_PORTS-1:0]              sealed_timeout;
  port_ctrl_live_t [                 NUM_PORTS-1:0]              sealed_port_ctrl;
  bcast_live_t     [              NUM_BC_CHANS-1:0]              sealed_bcast;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        sealed_vn[p][v]        = shadow_vn[p][v];
        sealed_vn[p][v].parity = parity_of(entry_bits_t'(shadow_vn[p][v]), VN_ENTRY_W);
      end
      for (int n = 0; n < NUM_VNS; n++) begin
        sealed_vn_inv[p][n]        = shadow_vn_inv[p][n];
        sealed_vn_inv[p][n].parity = parity_of(entry_bits_t'(shadow_vn_inv[p][n]), VN_INV_W);
      end
      sealed_timeout[p].limits      = shadow_timeout[p];
      sealed_timeout[p].src_parity  = ^shadow_timeout[p].src_stall;
      sealed_timeout[p].sink_parity = ^shadow_timeout[p].sink_stall;
      sealed_port_ctrl[p].ctrl      = shadow_port_ctrl[p];
      sealed_port_ctrl[p].parity    = ^shadow_port_ctrl[p];
    end
    for (int a = FIRST_LOG_ADDR; a < NUM_LOG_ADDRS; a++) begin
      sealed_route[a]        = shadow_route[a];
      sealed_route[a].parity = parity_of(entry_bits_t'(shadow_route[a]), ROUTE_W);
    end
    for (int c = 0; c < NUM_BC_CHANS; c++) begin
      sealed_bcast[c].chan   = shadow_bcast[c];
      sealed_bcast[c].parity = ^shadow_bcast[c];
    end
  end

  // ==========================================================================
  // Live tables
  // ==========================================================================
  // A commit loads every written shadow entry. The scrubber repairs one entry
  // at a time and never in a commit cycle: it restores a clean entry from its
  // shadow entry and clears one with an uncommitted write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          live_vn[p][v] <= vn_reset(VC_W'(v));
        end
      end
    end else if (commit || fix_vn) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          if (commit) begin
            if (dirty_vn[p][v]) live_vn[p][v] <= sealed_vn[p][v];
          end else if (fix_addr[9:5] == 5'(p) && fix_addr[4:2] == 3'(v)) begin
            live_vn[p][v] <= fix_clear ? '0 : sealed_vn[p][v];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int n = 0; n < NUM_VNS; n++) begin
          live_vn_inv[p][n] <= vn_inv_reset(n);
        end
      end
    end else if (commit || fix_vn_inv) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int n = 0; n < NUM_VNS; n++) begin
          if (commit) begin
            if (dirty_vn_inv[p][n]) live_vn_inv[p][n] <= sealed_vn_inv[p][n];
          end else if (fix_addr[11:8] == 4'(p) && fix_addr[7:2] == 6'(n)) begin
            live_vn_inv[p][n] <= fix_clear ? '0 : sealed_vn_inv[p][n];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_route <= '0;
    end else if (commit || fix_route) begin
      for (int a = FIRST_LOG_ADDR; a < NUM_LOG_ADDRS; a++) begin
        if (commit) begin
          if (dirty_route[a]) live_route[a] <= sealed_route[a];
        end else if (fix_addr[9:2] == 8'(a)) begin
          live_route[a] <= fix_clear ? '0 : sealed_route[a];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_timeout <= '0;
    end else if (commit || fix_timeout) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (commit) begin
          if (dirty_src_stall[p]) begin
            live_timeout[p].limits.src_stall <= sealed_timeout[p].limits.src_stall;
            live_timeout[p].src_parity       <= sealed_timeout[p].src_parity;
          end
          if (dirty_sink_stall[p]) begin
            live_timeout[p].limits.sink_stall <= sealed_timeout[p].limits.sink_stall;
            live_timeout[p].sink_parity       <= sealed_timeout[p].sink_parity;
          end
        end else if (fix_addr[7:3] == 5'(p)) begin
          if (fix_addr[2]) begin
            live_timeout[p].limits.sink_stall <= fix_clear ? '0 : sealed_timeout[p].limits.sink_stall;
            live_timeout[p].sink_parity <= !fix_clear && sealed_timeout[p].sink_parity;
          end else begin
            live_timeout[p].limits.src_stall <= fix_clear ? '0 : sealed_timeout[p].limits.src_stall;
            live_timeout[p].src_parity <= !fix_clear && sealed_timeout[p].src_parity;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        live_port_ctrl[p] <= port_ctrl_reset();
      end
    end else if (commit || fix_port_ctrl) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (commit) begin
          if (dirty_port_ctrl[p]) live_port_ctrl[p] <= sealed_port_ctrl[p];
        end else if (fix_addr[6:2] == 5'(p)) begin
          live_port_ctrl[p] <= fix_clear ? '0 : sealed_port_ctrl[p];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_bcast <= '0;
    end else if (commit || fix_bcast) begin
      for (int c = 0; c < NUM_BC_CHANS; c++) begin
        if (commit) begin
          if (dirty_bcast[c]) live_bcast[c] <= sealed_bcast[c];
        end else if (fix_addr[8:2] == 7'(c)) begin
          live_bcast[c] <= fix_clear ? '0 : sealed_bcast[c];
        end
      end
    end
  end

  // Path and invalid addresses have no routing entry
  assign cfg_vn_table                              = live_vn;
  assign cfg_vn_inv                                = live_vn_inv;
  assign cfg_route[FIRST_LOG_ADDR-1:0]             = '0;
  assign cfg_route[NUM_LOG_ADDRS-1:FIRST_LOG_ADDR] = live_route;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_out
    assign cfg_timeout[p]   = live_timeout[p].limits;
    assign cfg_port_ctrl[p] = live_port_ctrl[p].ctrl;
  end

  for (genvar c = 0; c < NUM_BC_CHANS; c++) begin : g_bcast_out
    assign cfg_bcast[c] = live_bcast[c].chan;
  end

endmodule
