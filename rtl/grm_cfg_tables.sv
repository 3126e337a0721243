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

  // Index fields of the table windows in the register map
  localparam int unsigned WORD_ADDR_W = 10;
  localparam int unsigned PORT_CTRL_FIELD_W = 5;
  localparam int unsigned TIMEOUT_FIELD_W = 5;
  localparam int unsigned BCAST_FIELD_W = 7;
  localparam int unsigned VN_PORT_FIELD_W = 5;
  localparam int unsigned VN_VC_FIELD_W = 3;
  localparam int unsigned ROUTE_INDEX_W = 8;
  localparam int unsigned INV_PORT_FIELD_W = 4;
  localparam int unsigned INV_VN_FIELD_W = 6;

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
  typedef struct packed {
    logic [PORT_W-1:0]        port_ctrl;
    logic [PORT_W-1:0]        timeout;
    logic                     sink;
    logic [BC_CHAN_W-1:0]     bcast;
    logic [PORT_W-1:0]        vn_port;
    logic [VC_W-1:0]          vn_vc;
    logic [ROUTE_INDEX_W-1:0] route;
    logic [PORT_W-1:0]        inv_port;
    logic [VN_W-1:0]          inv_vn;
  } index_t;

  // Entry index of each window at a word address, and whether it names an
  // entry of that table
  function automatic index_t index_of(logic [WORD_ADDR_W+1:2] word);
    index_t index;
    index.port_ctrl = PORT_W'(word[2+:PORT_CTRL_FIELD_W]);
    index.timeout   = PORT_W'(word[3+:TIMEOUT_FIELD_W]);
    index.sink      = word[2];
    index.bcast     = BC_CHAN_W'(word[2+:BCAST_FIELD_W]);
    index.vn_port   = PORT_W'(word[5+:VN_PORT_FIELD_W]);
    index.vn_vc     = VC_W'(word[2+:VN_VC_FIELD_W]);
    index.route     = word[2+:ROUTE_INDEX_W];
    index.inv_port  = PORT_W'(word[8+:INV_PORT_FIELD_W]);
    index.inv_vn    = VN_W'(word[2+:INV_VN_FIELD_W]);
    return index;
  endfunction

  typedef struct packed {
    logic port_ctrl;
    logic timeout;
    logic bcast;
    logic vn;
    logic route;
    logic inv;
  } in_range_t;

  function automatic in_range_t in_range_of(logic [WORD_ADDR_W+1:2] word);
    in_range_t ok;
    ok.port_ctrl = 32'(word[2+:PORT_CTRL_FIELD_W]) < NUM_PORTS;
    ok.timeout = 32'(word[3+:TIMEOUT_FIELD_W]) < NUM_PORTS;
    ok.bcast = 32'(word[2+:BCAST_FIELD_W]) < NUM_BC_CHANS;
    ok.vn = 32'(word[5+:VN_PORT_FIELD_W]) < NUM_PORTS && 32'(word[2+:VN_VC_FIELD_W]) < NUM_VCS;
    ok.route = 32'(word[2+:ROUTE_INDEX_W]) >= FIRST_LOG_ADDR;
    ok.inv = 32'(word[8+:INV_PORT_FIELD_W]) < NUM_PORTS && 32'(word[2+:INV_VN_FIELD_W]) < NUM_VNS;
    return ok;
  endfunction

  index_t    access;
  in_range_t access_ok;

  assign access    = index_of(word_addr);
  assign access_ok = in_range_of(word_addr);

  logic write_port_ctrl;
  logic write_timeout;
  logic write_bcast;
  logic write_vn;
  logic write_route;

  assign write_port_ctrl = write_en && sel_port_ctrl && access_ok.port_ctrl;
  assign write_timeout   = write_en && sel_timeout && access_ok.timeout;
  assign write_bcast     = write_en && sel_bcast && access_ok.bcast;
  assign write_vn        = write_en && sel_vn_map && access_ok.vn;
  assign write_route     = write_en && sel_route && access_ok.route;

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

  // VN_MAP check against the other VCs of the addressed port
  vn_entry_t [NUM_VCS-1:0] vn_row;
  vn_entry_t               vn_old;
  vn_entry_t               vn_new;
  logic      [NUM_VCS-1:0] vn_clash;

  assign vn_new = vn_from_word(write_data);
  assign vn_row = access_ok.vn ? shadow_vn[access.vn_port] : '0;
  assign vn_old = vn_row[access.vn_vc];

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vn_clash
    assign vn_clash[v] = (access.vn_vc != VC_W'(v)) && vn_new.valid && vn_row[v].valid &&
                         (vn_row[v].vn == vn_new.vn);
  end

  assign vn_map_conflict = sel_vn_map && |vn_clash;

  // New entries, checked for legality by the register port
  route_entry_t route_new;
  port_ctrl_t   port_ctrl_new;

  assign route_new     = route_from_word(write_data);
  assign port_ctrl_new = port_ctrl_from_word(write_data);

  // VN table and its inverse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          shadow_vn[p][v] <= vn_reset(VC_W'(v));
        end
      end
    end else if (write_vn) begin
      shadow_vn[access.vn_port][access.vn_vc] <= vn_new;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_vn <= '0;
    end else if (commit) begin
      dirty_vn <= '0;
    end else if (write_vn) begin
      dirty_vn[access.vn_port][access.vn_vc] <= 1'b1;
    end
  end

  // The new mapping is applied after the old one is cleared, so rewriting
  // an entry with its current value leaves the inverse entry valid
  vn_inv_entry_t vn_inv_new;

  always_comb begin
    vn_inv_new       = '0;
    vn_inv_new.valid = 1'b1;
    vn_inv_new.vc    = access.vn_vc;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int n = 0; n < NUM_VNS; n++) begin
          shadow_vn_inv[p][n] <= vn_inv_reset(n);
        end
      end
    end else if (write_vn) begin
      if (vn_old.valid) shadow_vn_inv[access.vn_port][vn_old.vn] <= '0;
      if (vn_new.valid) shadow_vn_inv[access.vn_port][vn_new.vn] <= vn_inv_new;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_vn_inv <= '0;
    end else if (commit) begin
      dirty_vn_inv <= '0;
    end else if (write_vn) begin
      if (vn_old.valid) dirty_vn_inv[access.vn_port][vn_old.vn] <= 1'b1;
      if (vn_new.valid) dirty_vn_inv[access.vn_port][vn_new.vn] <= 1'b1;
    end
  end

  // Routing table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_route <= '0;
    end else if (write_route) begin
      shadow_route[access.route] <= route_new;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_route <= '0;
    end else if (commit) begin
      dirty_route <= '0;
    end else if (write_route) begin
      dirty_route[access.route] <= 1'b1;
    end
  end

  // Timeouts, port control and broadcast channels
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_timeout <= '0;
    end else if (write_timeout) begin
      if (access.sink) shadow_timeout[access.timeout].sink_stall <= write_data[TIMEOUT_W-1:0];
      else shadow_timeout[access.timeout].src_stall <= write_data[TIMEOUT_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_src_stall  <= '0;
      dirty_sink_stall <= '0;
    end else if (commit) begin
      dirty_src_stall  <= '0;
      dirty_sink_stall <= '0;
    end else if (write_timeout) begin
      if (access.sink) dirty_sink_stall[access.timeout] <= 1'b1;
      else dirty_src_stall[access.timeout] <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        shadow_port_ctrl[p].enable      <= 1'b1;
        shadow_port_ctrl[p].share_limit <= SHARE_W'(MAX_SHARE);
      end
    end else if (write_port_ctrl) begin
      shadow_port_ctrl[access.port_ctrl] <= port_ctrl_new;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_port_ctrl <= '0;
    end else if (commit) begin
      dirty_port_ctrl <= '0;
    end else if (write_port_ctrl) begin
      dirty_port_ctrl[access.port_ctrl] <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_bcast <= '0;
    end else if (write_bcast) begin
      shadow_bcast[access.bcast] <= bcast_from_word(write_data);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_bcast <= '0;
    end else if (commit) begin
      dirty_bcast <= '0;
    end else if (write_bcast) begin
      dirty_bcast[access.bcast] <= 1'b1;
    end
  end

  // ==========================================================================
  // Shadow read
  // ==========================================================================
  always_comb begin
    read_data = '0;
    if (sel_port_ctrl && access_ok.port_ctrl) begin
      read_data = port_ctrl_to_word(shadow_port_ctrl[access.port_ctrl]);
    end else if (sel_timeout && access_ok.timeout) begin
      read_data = access.sink ? 32'(shadow_timeout[access.timeout].sink_stall) :
                                32'(shadow_timeout[access.timeout].src_stall);
    end else if (sel_bcast && access_ok.bcast) begin
      read_data = bcast_to_word(shadow_bcast[access.bcast]);
    end else if (sel_vn_map && access_ok.vn) begin
      read_data = vn_to_word(vn_old);
    end else if (sel_route && access_ok.route) begin
      read_data = route_to_word(shadow_route[access.route]);
    end else if (sel_vn_inv && access_ok.inv) begin
      read_data = vn_inv_to_word(shadow_vn_inv[access.inv_port][access.inv_vn]);
    end
  end

  // ==========================================================================
  // Scrubber
  // ==========================================================================
  // The live routing table is indexed by the whole address byte, as the
  // datapath and fault injection see it. Path and invalid addresses keep
  // their reset value, an empty entry.
  vn_entry_t       [    NUM_PORTS-1:0][NUM_VCS-1:0] live_vn;
  vn_inv_entry_t   [    NUM_PORTS-1:0][NUM_VNS-1:0] live_vn_inv;
  route_entry_t    [NUM_LOG_ADDRS-1:0]              live_route;
  timeout_live_t   [    NUM_PORTS-1:0]              live_timeout;
  port_ctrl_live_t [    NUM_PORTS-1:0]              live_port_ctrl;
  bcast_live_t     [ NUM_BC_CHANS-1:0]              live_bcast;

  logic                                             fix_valid;
  logic            [   APB_ADDR_W-1:0]              fix_addr;
  logic                                             fix_clear;

  grm_cfg_scrub u_scrub (
      .clk             (clk),
      .rst_n           (rst_n),
      .live_vn         (live_vn),
      .live_vn_inv     (live_vn_inv),
      .live_route      (live_route[NUM_LOG_ADDRS-1:FIRST_LOG_ADDR]),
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
  index_t    fix;
  in_range_t fix_ok;
  logic      fix_port_ctrl;
  logic      fix_timeout;
  logic      fix_bcast;
  logic      fix_vn;
  logic      fix_route;
  logic      fix_vn_inv;

  assign fix           = index_of(fix_addr[WORD_ADDR_W+1:2]);
  assign fix_ok        = in_range_of(fix_addr[WORD_ADDR_W+1:2]);
  assign fix_port_ctrl = fix_valid && fix_addr[15:7] == WIN_PORT_CTRL[15:7] && fix_ok.port_ctrl;
  assign fix_timeout   = fix_valid && fix_addr[15:8] == WIN_TIMEOUT[15:8] && fix_ok.timeout;
  assign fix_bcast     = fix_valid && fix_addr[15:9] == WIN_BCAST[15:9] && fix_ok.bcast;
  assign fix_vn        = fix_valid && fix_addr[15:10] == WIN_VN_MAP[15:10] && fix_ok.vn;
  assign fix_route     = fix_valid && fix_addr[15:10] == WIN_ROUTE[15:10] && fix_ok.route;
  assign fix_vn_inv    = fix_valid && fix_addr[15:12] == WIN_VN_INV[15:12] && fix_ok.inv;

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
  // shadow entry and clears one with an uncommitted write. The repaired entry
  // is decoded to a load enable, so each entry loads from its own shadow
  // entry and no table is read through a multiplexer.
  logic [                 NUM_PORTS-1:0][NUM_VCS-1:0] fix_vn_hit;
  logic [                 NUM_PORTS-1:0][NUM_VNS-1:0] fix_vn_inv_hit;
  logic [NUM_LOG_ADDRS-1:FIRST_LOG_ADDR]              fix_route_hit;
  logic [                 NUM_PORTS-1:0]              fix_src_hit;
  logic [                 NUM_PORTS-1:0]              fix_sink_hit;
  logic [                 NUM_PORTS-1:0]              fix_port_ctrl_hit;
  logic [              NUM_BC_CHANS-1:0]              fix_bcast_hit;

  always_comb begin
    fix_vn_hit                               = '0;
    fix_vn_inv_hit                           = '0;
    fix_route_hit                            = '0;
    fix_src_hit                              = '0;
    fix_sink_hit                             = '0;
    fix_port_ctrl_hit                        = '0;
    fix_bcast_hit                            = '0;
    fix_vn_hit[fix.vn_port][fix.vn_vc]       = fix_vn;
    fix_vn_inv_hit[fix.inv_port][fix.inv_vn] = fix_vn_inv;
    fix_route_hit[fix.route]                 = fix_route;
    fix_src_hit[fix.timeout]                 = fix_timeout && !fix.sink;
    fix_sink_hit[fix.timeout]                = fix_timeout && fix.sink;
    fix_port_ctrl_hit[fix.port_ctrl]         = fix_port_ctrl;
    fix_bcast_hit[fix.bcast]                 = fix_bcast;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          live_vn[p][v] <= vn_reset(VC_W'(v));
        end
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          if (commit ? dirty_vn[p][v] : fix_vn_hit[p][v]) begin
            live_vn[p][v] <= (fix_clear && !commit) ? '0 : sealed_vn[p][v];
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
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int n = 0; n < NUM_VNS; n++) begin
          if (commit ? dirty_vn_inv[p][n] : fix_vn_inv_hit[p][n]) begin
            live_vn_inv[p][n] <= (fix_clear && !commit) ? '0 : sealed_vn_inv[p][n];
          end
        end
      end
    end
  end

  // Path and invalid addresses hold an empty entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_route <= '0;
    end else begin
      live_route[FIRST_LOG_ADDR-1:0] <= '0;
      for (int a = FIRST_LOG_ADDR; a < NUM_LOG_ADDRS; a++) begin
        if (commit ? dirty_route[a] : fix_route_hit[a]) begin
          live_route[a] <= (fix_clear && !commit) ? '0 : sealed_route[a];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_timeout <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (commit ? dirty_src_stall[p] : fix_src_hit[p]) begin
          live_timeout[p].limits.src_stall <=
              (fix_clear && !commit) ? '0 : sealed_timeout[p].limits.src_stall;
          live_timeout[p].src_parity <= !(fix_clear && !commit) && sealed_timeout[p].src_parity;
        end
        if (commit ? dirty_sink_stall[p] : fix_sink_hit[p]) begin
          live_timeout[p].limits.sink_stall <=
              (fix_clear && !commit) ? '0 : sealed_timeout[p].limits.sink_stall;
          live_timeout[p].sink_parity <= !(fix_clear && !commit) && sealed_timeout[p].sink_parity;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        live_port_ctrl[p] <= port_ctrl_reset();
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (commit ? dirty_port_ctrl[p] : fix_port_ctrl_hit[p]) begin
          live_port_ctrl[p] <= (fix_clear && !commit) ? '0 : sealed_port_ctrl[p];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_bcast <= '0;
    end else begin
      for (int c = 0; c < NUM_BC_CHANS; c++) begin
        if (commit ? dirty_bcast[c] : fix_bcast_hit[c]) begin
          live_bcast[c] <= (fix_clear && !commit) ? '0 : sealed_bcast[c];
        end
      end
    end
  end

  assign cfg_vn_table = live_vn;
  assign cfg_vn_inv   = live_vn_inv;
  assign cfg_route    = live_route;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_out
    assign cfg_timeout[p]   = live_timeout[p].limits;
    assign cfg_port_ctrl[p] = live_port_ctrl[p].ctrl;
  end

  for (genvar c = 0; c < NUM_BC_CHANS; c++) begin : g_bcast_out
    assign cfg_bcast[c] = live_bcast[c].chan;
  end

endmodule
