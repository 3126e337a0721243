// ============================================================================
// grm_cfg_tables.sv : shadow and live configuration tables
// ============================================================================

module grm_cfg_tables
  import grm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Access of the next cycle, word address bits of the APB map
    input logic        next_sel_port_ctrl,
    input logic        next_sel_timeout,
    input logic        next_sel_bcast,
    input logic        next_sel_vn_map,
    input logic        next_sel_route,
    input logic        next_sel_vn_inv,
    input logic [11:2] next_word_addr,
    input logic [31:0] next_write_data,
    input logic        next_write,
    input logic        next_commit,

    // Access of this cycle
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

  // The routing and broadcast tables are read in groups of entries, each
  // with its own copy of the index
  localparam int unsigned ROUTE_GROUP_W = 4;
  localparam int unsigned ROUTE_GROUP_SIZE = 2 ** ROUTE_GROUP_W;
  localparam int unsigned ROUTE_GROUPS = NUM_LOG_ADDRS / ROUTE_GROUP_SIZE;
  localparam int unsigned FIRST_ROUTE_GROUP = FIRST_LOG_ADDR / ROUTE_GROUP_SIZE;
  localparam int unsigned BCAST_GROUP_W = 4;
  localparam int unsigned BCAST_GROUPS = NUM_BC_CHANS / 2 ** BCAST_GROUP_W;

  if (FIRST_LOG_ADDR % ROUTE_GROUP_SIZE != 0 || NUM_LOG_ADDRS % ROUTE_GROUP_SIZE != 0)
  begin : g_route_group_check
    $error("grm_cfg_tables: routing table not a whole number of groups");
  end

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

  // ==========================================================================
  // Strobes of the next access
  // ==========================================================================
  // The register port decodes each access in the cycle before it, and every
  // entry gets its own registered write strobe. The write data, indexes and
  // read selects are registered per table, and per group of entries where a
  // table is large, so that no flop drives a whole table.
  index_t next;

  assign next = index_of(next_word_addr);

  logic [                 NUM_PORTS-1:0]              write_port_ctrl_q;
  logic [                 NUM_PORTS-1:0]              write_src_q;
  logic [                 NUM_PORTS-1:0]              write_sink_q;
  logic [              NUM_BC_CHANS-1:0]              write_bcast_q;
  logic [                 NUM_PORTS-1:0][NUM_VCS-1:0] write_vn_q;
  logic [NUM_LOG_ADDRS-1:FIRST_LOG_ADDR]              write_route_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_port_ctrl_q <= '0;
      write_src_q       <= '0;
      write_sink_q      <= '0;
      write_bcast_q     <= '0;
      write_vn_q        <= '0;
      write_route_q     <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        write_port_ctrl_q[p] <= next_write && next_sel_port_ctrl && next.port_ctrl == PORT_W'(p);
        write_src_q[p]  <= next_write && next_sel_timeout && !next.sink && next.timeout == PORT_W'(p);
        write_sink_q[p] <= next_write && next_sel_timeout && next.sink && next.timeout == PORT_W'(p);
        for (int v = 0; v < NUM_VCS; v++) begin
          write_vn_q[p][v] <= next_write && next_sel_vn_map && next.vn_port == PORT_W'(p) &&
                              next.vn_vc == VC_W'(v);
        end
      end
      for (int c = 0; c < NUM_BC_CHANS; c++) begin
        write_bcast_q[c] <= next_write && next_sel_bcast && next.bcast == BC_CHAN_W'(c);
      end
      for (int a = FIRST_LOG_ADDR; a < NUM_LOG_ADDRS; a++) begin
        write_route_q[a] <= next_write && next_sel_route && next.route == ROUTE_INDEX_W'(a);
      end
    end
  end

  // Read selects
  logic                                                  read_port_ctrl_q;
  logic                                                  read_src_q;
  logic                                                  read_sink_q;
  logic [      BCAST_GROUPS-1:0]                         read_bcast_q;
  logic [         NUM_PORTS-1:0]                         read_vn_q;
  logic [      ROUTE_GROUPS-1:FIRST_ROUTE_GROUP]         read_route_q;
  logic [         NUM_PORTS-1:0]                         read_inv_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_port_ctrl_q <= 1'b0;
      read_src_q       <= 1'b0;
      read_sink_q      <= 1'b0;
      read_bcast_q     <= '0;
      read_vn_q        <= '0;
      read_route_q     <= '0;
      read_inv_q       <= '0;
    end else begin
      read_port_ctrl_q <= next_sel_port_ctrl;
      read_src_q       <= next_sel_timeout && !next.sink;
      read_sink_q      <= next_sel_timeout && next.sink;
      for (int g = 0; g < BCAST_GROUPS; g++) begin
        read_bcast_q[g] <= next_sel_bcast &&
                           next.bcast[BC_CHAN_W-1:BCAST_GROUP_W] == (BC_CHAN_W - BCAST_GROUP_W)'(g);
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        read_vn_q[p]  <= next_sel_vn_map && next.vn_port == PORT_W'(p);
        read_inv_q[p] <= next_sel_vn_inv && next.inv_port == PORT_W'(p);
      end
      for (int g = FIRST_ROUTE_GROUP; g < ROUTE_GROUPS; g++) begin
        read_route_q[g] <= next_sel_route &&
                           next.route[ROUTE_INDEX_W-1:ROUTE_GROUP_W] ==
                           (ROUTE_INDEX_W - ROUTE_GROUP_W)'(g);
      end
    end
  end

  // Indexes and write data, each loaded only for its own table or group
  logic           [PORT_W-1:0]                                      port_ctrl_index_q;
  port_ctrl_t                                                       port_ctrl_new_q;
  logic           [PORT_W-1:0]                                      src_index_q;
  logic           [PORT_W-1:0]                                      sink_index_q;
  logic           [TIMEOUT_W-1:0]                                   timeout_new_q;
  logic           [BCAST_GROUPS-1:0][BCAST_GROUP_W-1:0]             bcast_index_q;
  bcast_entry_t                                                     bcast_new_q;
  logic           [NUM_PORTS-1:0][VC_W-1:0]                         vn_vc_q;
  vn_entry_t                                                        vn_new_q;
  logic           [NUM_VNS-1:0]                                     vn_new_hot_q;
  route_entry_t                                                     route_new_q;
  logic           [ROUTE_GROUPS-1:FIRST_ROUTE_GROUP][ROUTE_GROUP_W-1:0] route_index_q;
  logic           [NUM_PORTS-1:0][VN_W-1:0]                         inv_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_ctrl_index_q <= '0;
      port_ctrl_new_q   <= '0;
    end else if (next_sel_port_ctrl) begin
      port_ctrl_index_q <= next.port_ctrl;
      port_ctrl_new_q   <= port_ctrl_from_word(next_write_data);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_new_q <= '0;
    end else if (next_sel_timeout) begin
      timeout_new_q <= next_write_data[TIMEOUT_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_index_q <= '0;
    end else if (next_sel_timeout && !next.sink) begin
      src_index_q <= next.timeout;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sink_index_q <= '0;
    end else if (next_sel_timeout && next.sink) begin
      sink_index_q <= next.timeout;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bcast_new_q <= '0;
    end else if (next_sel_bcast) begin
      bcast_new_q <= bcast_from_word(next_write_data);
    end
  end

  for (genvar g = 0; g < BCAST_GROUPS; g++) begin : g_bcast_index
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bcast_index_q[g] <= '0;
      end else if (next_sel_bcast && next.bcast[BC_CHAN_W-1:BCAST_GROUP_W] ==
                   (BC_CHAN_W - BCAST_GROUP_W)'(g)) begin
        bcast_index_q[g] <= next.bcast[BCAST_GROUP_W-1:0];
      end
    end
  end

  // Each port checks a VN_MAP write against its own row with its own copy
  // of the VC index
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_vn_vc
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        vn_vc_q[p] <= '0;
      end else if (next_sel_vn_map && next.vn_port == PORT_W'(p)) begin
        vn_vc_q[p] <= next.vn_vc;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vn_new_q     <= '0;
      vn_new_hot_q <= '0;
    end else if (next_sel_vn_map) begin
      vn_new_q     <= vn_from_word(next_write_data);
      vn_new_hot_q <= NUM_VNS'(next_write_data[8]) << next_write_data[VN_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_new_q <= '0;
    end else if (next_sel_route) begin
      route_new_q <= route_from_word(next_write_data);
    end
  end

  for (genvar g = FIRST_ROUTE_GROUP; g < ROUTE_GROUPS; g++) begin : g_route_index
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        route_index_q[g] <= '0;
      end else if (next_sel_route && next.route[ROUTE_INDEX_W-1:ROUTE_GROUP_W] ==
                   (ROUTE_INDEX_W - ROUTE_GROUP_W)'(g)) begin
        route_index_q[g] <= next.route[ROUTE_GROUP_W-1:0];
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_inv_index
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inv_index_q[p] <= '0;
      end else if (next_sel_vn_inv && next.inv_port == PORT_W'(p)) begin
        inv_index_q[p] <= next.inv_vn;
      end
    end
  end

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

  // A commit loads the written entries of every group that may hold one.
  // The loads are registered per group from the commit decoded a cycle
  // ahead, and a group with nothing written keeps its load low.
  logic                                          load_port_ctrl_q;
  logic                                          load_timeout_q;
  logic                                          load_bcast_q;
  logic [         NUM_PORTS-1:0]                 load_vn_q;
  logic [      ROUTE_GROUPS-1:FIRST_ROUTE_GROUP] load_route_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_port_ctrl_q <= 1'b0;
      load_timeout_q   <= 1'b0;
      load_bcast_q     <= 1'b0;
      load_vn_q        <= '0;
      load_route_q     <= '0;
    end else begin
      load_port_ctrl_q <= next_commit && |{dirty_port_ctrl, write_port_ctrl_q};
      load_timeout_q   <= next_commit &&
                          |{dirty_src_stall, dirty_sink_stall, write_src_q, write_sink_q};
      load_bcast_q     <= next_commit && |{dirty_bcast, write_bcast_q};
      for (int p = 0; p < NUM_PORTS; p++) begin
        load_vn_q[p] <= next_commit && |{dirty_vn[p], dirty_vn_inv[p], write_vn_q[p]};
      end
      for (int g = FIRST_ROUTE_GROUP; g < ROUTE_GROUPS; g++) begin
        load_route_q[g] <= next_commit &&
                           |{dirty_route[g*ROUTE_GROUP_SIZE+:ROUTE_GROUP_SIZE],
                             write_route_q[g*ROUTE_GROUP_SIZE+:ROUTE_GROUP_SIZE]};
      end
    end
  end

  // VN_MAP check against the other VCs of each port, and the entry it
  // replaces. The check reads the shadow table of this cycle, because the
  // access before may have changed it.
  vn_entry_t [NUM_PORTS-1:0]              vn_old;
  logic      [NUM_PORTS-1:0]              vn_clash;
  logic      [NUM_PORTS-1:0]              vn_write;
  logic      [NUM_PORTS-1:0][NUM_VNS-1:0] vn_old_hot;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_vn_check
    logic [NUM_VCS-1:0] clash;

    assign vn_old[p] = shadow_vn[p][vn_vc_q[p]];

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      assign clash[v] = (vn_vc_q[p] != VC_W'(v)) && vn_new_q.valid && shadow_vn[p][v].valid &&
                        (shadow_vn[p][v].vn == vn_new_q.vn);
    end

    assign vn_clash[p]   = |clash;
    assign vn_write[p]   = |write_vn_q[p] && !vn_clash[p];
    assign vn_old_hot[p] = NUM_VNS'(vn_old[p].valid) << vn_old[p].vn;
  end

  assign vn_map_conflict = |(read_vn_q & vn_clash);

  // VN table and its inverse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          shadow_vn[p][v] <= vn_reset(VC_W'(v));
        end
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          if (write_vn_q[p][v] && !vn_clash[p]) shadow_vn[p][v] <= vn_new_q;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_vn <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          if (load_vn_q[p]) dirty_vn[p][v] <= 1'b0;
          else if (write_vn_q[p][v] && !vn_clash[p]) dirty_vn[p][v] <= 1'b1;
        end
      end
    end
  end

  // The new mapping is applied after the old one is cleared, so rewriting
  // an entry with its current value leaves the inverse entry valid
  vn_inv_entry_t [NUM_PORTS-1:0] vn_inv_new;

  always_comb begin
    vn_inv_new = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      vn_inv_new[p].valid = 1'b1;
      vn_inv_new[p].vc    = vn_vc_q[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int n = 0; n < NUM_VNS; n++) begin
          shadow_vn_inv[p][n] <= vn_inv_reset(n);
        end
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int n = 0; n < NUM_VNS; n++) begin
          if (vn_write[p] && vn_new_hot_q[n]) shadow_vn_inv[p][n] <= vn_inv_new[p];
          else if (vn_write[p] && vn_old_hot[p][n]) shadow_vn_inv[p][n] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_vn_inv <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int n = 0; n < NUM_VNS; n++) begin
          if (load_vn_q[p]) dirty_vn_inv[p][n] <= 1'b0;
          else if (vn_write[p] && (vn_new_hot_q[n] || vn_old_hot[p][n]))
            dirty_vn_inv[p][n] <= 1'b1;
        end
      end
    end
  end

  // Routing table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_route <= '0;
    end else begin
      for (int a = FIRST_LOG_ADDR; a < NUM_LOG_ADDRS; a++) begin
        if (write_route_q[a]) shadow_route[a] <= route_new_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_route <= '0;
    end else begin
      for (int a = FIRST_LOG_ADDR; a < NUM_LOG_ADDRS; a++) begin
        if (load_route_q[a/ROUTE_GROUP_SIZE]) dirty_route[a] <= 1'b0;
        else if (write_route_q[a]) dirty_route[a] <= 1'b1;
      end
    end
  end

  // Timeouts, port control and broadcast channels
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_timeout <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (write_src_q[p]) shadow_timeout[p].src_stall <= timeout_new_q;
        if (write_sink_q[p]) shadow_timeout[p].sink_stall <= timeout_new_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_src_stall  <= '0;
      dirty_sink_stall <= '0;
    end else if (load_timeout_q) begin
      dirty_src_stall  <= '0;
      dirty_sink_stall <= '0;
    end else begin
      dirty_src_stall  <= dirty_src_stall | write_src_q;
      dirty_sink_stall <= dirty_sink_stall | write_sink_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        shadow_port_ctrl[p].enable      <= 1'b1;
        shadow_port_ctrl[p].share_limit <= SHARE_W'(MAX_SHARE);
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (write_port_ctrl_q[p]) shadow_port_ctrl[p] <= port_ctrl_new_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_port_ctrl <= '0;
    end else if (load_port_ctrl_q) begin
      dirty_port_ctrl <= '0;
    end else begin
      dirty_port_ctrl <= dirty_port_ctrl | write_port_ctrl_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_bcast <= '0;
    end else begin
      for (int c = 0; c < NUM_BC_CHANS; c++) begin
        if (write_bcast_q[c]) shadow_bcast[c] <= bcast_new_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_bcast <= '0;
    end else if (load_bcast_q) begin
      dirty_bcast <= '0;
    end else begin
      dirty_bcast <= dirty_bcast | write_bcast_q;
    end
  end

  // ==========================================================================
  // Shadow read
  // ==========================================================================
  // At most one select is high, so the tables and groups are combined by OR
  logic [31:0] port_ctrl_word;
  logic [31:0] timeout_word;
  logic [31:0] bcast_word;
  logic [31:0] vn_word;
  logic [31:0] route_word;
  logic [31:0] inv_word;

  always_comb begin
    port_ctrl_word = '0;
    timeout_word   = '0;
    bcast_word     = '0;
    vn_word        = '0;
    route_word     = '0;
    inv_word       = '0;

    if (read_port_ctrl_q) begin
      port_ctrl_word = port_ctrl_to_word(shadow_port_ctrl[port_ctrl_index_q]);
    end
    if (read_src_q) begin
      timeout_word = 32'(shadow_timeout[src_index_q].src_stall);
    end
    if (read_sink_q) begin
      timeout_word = 32'(shadow_timeout[sink_index_q].sink_stall);
    end
    for (int g = 0; g < BCAST_GROUPS; g++) begin
      if (read_bcast_q[g]) begin
        bcast_word |= bcast_to_word(shadow_bcast[g*2**BCAST_GROUP_W+int'(bcast_index_q[g])]);
      end
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      if (read_vn_q[p]) vn_word |= vn_to_word(vn_old[p]);
      if (read_inv_q[p]) inv_word |= vn_inv_to_word(shadow_vn_inv[p][inv_index_q[p]]);
    end

    for (int g = FIRST_ROUTE_GROUP; g < ROUTE_GROUPS; g++) begin
      if (read_route_q[g]) begin
        route_word |= route_to_word(shadow_route[g*ROUTE_GROUP_SIZE+int'(route_index_q[g])]);
      end
    end
  end

  assign read_data = port_ctrl_word | timeout_word | bcast_word | vn_word | route_word | inv_word;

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
          if ((load_vn_q[p] && dirty_vn[p][v]) || fix_vn_hit[p][v]) begin
            live_vn[p][v] <= (fix_vn_hit[p][v] && fix_clear) ? '0 : sealed_vn[p][v];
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
          if ((load_vn_q[p] && dirty_vn_inv[p][n]) || fix_vn_inv_hit[p][n]) begin
            live_vn_inv[p][n] <= (fix_vn_inv_hit[p][n] && fix_clear) ? '0 : sealed_vn_inv[p][n];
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
        if ((load_route_q[a/ROUTE_GROUP_SIZE] && dirty_route[a]) || fix_route_hit[a]) begin
          live_route[a] <= (fix_route_hit[a] && fix_clear) ? '0 : sealed_route[a];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_timeout <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if ((load_timeout_q && dirty_src_stall[p]) || fix_src_hit[p]) begin
          live_timeout[p].limits.src_stall <=
              (fix_src_hit[p] && fix_clear) ? '0 : sealed_timeout[p].limits.src_stall;
          live_timeout[p].src_parity <= !(fix_src_hit[p] && fix_clear) &&
                                        sealed_timeout[p].src_parity;
        end
        if ((load_timeout_q && dirty_sink_stall[p]) || fix_sink_hit[p]) begin
          live_timeout[p].limits.sink_stall <=
              (fix_sink_hit[p] && fix_clear) ? '0 : sealed_timeout[p].limits.sink_stall;
          live_timeout[p].sink_parity <= !(fix_sink_hit[p] && fix_clear) &&
                                         sealed_timeout[p].sink_parity;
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
        if ((load_port_ctrl_q && dirty_port_ctrl[p]) || fix_port_ctrl_hit[p]) begin
          live_port_ctrl[p] <= (fix_port_ctrl_hit[p] && fix_clear) ? '0 : sealed_port_ctrl[p];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_bcast <= '0;
    end else begin
      for (int c = 0; c < NUM_BC_CHANS; c++) begin
        if ((load_bcast_q && dirty_bcast[c]) || fix_bcast_hit[c]) begin
          live_bcast[c] <= (fix_bcast_hit[c] && fix_clear) ? '0 : sealed_bcast[c];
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
