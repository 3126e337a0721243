// ============================================================================
// grm_cfg_scrub.sv : background parity walk of the live tables
// ============================================================================

module grm_cfg_scrub
  import grm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Live tables
    input vn_entry_t       [                 NUM_PORTS-1:0][NUM_VCS-1:0] live_vn,
    input vn_inv_entry_t   [                 NUM_PORTS-1:0][NUM_VNS-1:0] live_vn_inv,
    input route_entry_t    [NUM_LOG_ADDRS-1:FIRST_LOG_ADDR]              live_route,
    input timeout_live_t   [                 NUM_PORTS-1:0]              live_timeout,
    input port_ctrl_live_t [                 NUM_PORTS-1:0]              live_port_ctrl,
    input bcast_live_t     [              NUM_BC_CHANS-1:0]              live_bcast,

    // Uncommitted writes of the shadow tables
    input logic [                 NUM_PORTS-1:0][NUM_VCS-1:0] dirty_vn,
    input logic [                 NUM_PORTS-1:0][NUM_VNS-1:0] dirty_vn_inv,
    input logic [NUM_LOG_ADDRS-1:FIRST_LOG_ADDR]              dirty_route,
    input logic [                 NUM_PORTS-1:0]              dirty_src_stall,
    input logic [                 NUM_PORTS-1:0]              dirty_sink_stall,
    input logic [                 NUM_PORTS-1:0]              dirty_port_ctrl,
    input logic [              NUM_BC_CHANS-1:0]              dirty_bcast,
    input logic                                               commit,

    // Repair of one entry, named by its register address
    output logic                  scrub_fix_valid,
    output logic [APB_ADDR_W-1:0] scrub_fix_addr,
    output logic                  scrub_fix_clear,
    output logic [          31:0] scrub_info
);

  localparam int unsigned COUNT_W = 8;

  localparam logic [APB_ADDR_W-1:0] LAST_PORT_CTRL = WIN_PORT_CTRL + APB_ADDR_W'(4 * (NUM_PORTS - 1));
  localparam logic [APB_ADDR_W-1:0] LAST_TIMEOUT = WIN_TIMEOUT + APB_ADDR_W'(8 * NUM_PORTS - 4);
  localparam logic [APB_ADDR_W-1:0] LAST_BCAST = WIN_BCAST + APB_ADDR_W'(4 * (NUM_BC_CHANS - 1));
  localparam logic [APB_ADDR_W-1:0] FIRST_ROUTE = WIN_ROUTE + APB_ADDR_W'(4 * FIRST_LOG_ADDR);
  localparam logic [APB_ADDR_W-1:0] LAST_ROUTE = WIN_ROUTE + APB_ADDR_W'(4 * (NUM_LOG_ADDRS - 1));

  // Byte-address position of the port index in the two-level windows
  localparam int unsigned VN_MAP_PORT_LSB = 5;
  localparam int unsigned VN_INV_PORT_LSB = 8;
  localparam int unsigned ROUTE_INDEX_W = 8;

  typedef enum logic [2:0] {
    TBL_PORT_CTRL,
    TBL_TIMEOUT,
    TBL_BCAST,
    TBL_VN_MAP,
    TBL_ROUTE,
    TBL_VN_INV
  } table_e;

  // Table and entry fields of a register address
  typedef struct packed {
    table_e                   tbl;
    logic [PORT_W-1:0]        port;
    logic                     sink;
    logic [BC_CHAN_W-1:0]     chan;
    logic [VC_W-1:0]          vc;
    logic [ROUTE_INDEX_W-1:0] route;
    logic [VN_W-1:0]          vn;
  } entry_t;

  // Entries sit at word addresses, and the walk names only existing entries
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic entry_t entry_of(logic [APB_ADDR_W-1:0] addr);
    entry_t entry;
    entry       = '0;
    entry.sink  = addr[2];
    entry.chan  = addr[2+:BC_CHAN_W];
    entry.vc    = addr[2+:VC_W];
    entry.vn    = addr[2+:VN_W];
    entry.route = addr[2+:ROUTE_INDEX_W];
    if (addr[15:12] == WIN_VN_INV[15:12]) begin
      entry.tbl  = TBL_VN_INV;
      entry.port = addr[VN_INV_PORT_LSB+:PORT_W];
    end else if (addr[15:10] == WIN_ROUTE[15:10]) begin
      entry.tbl = TBL_ROUTE;
    end else if (addr[15:10] == WIN_VN_MAP[15:10]) begin
      entry.tbl  = TBL_VN_MAP;
      entry.port = addr[VN_MAP_PORT_LSB+:PORT_W];
    end else if (addr[15:9] == WIN_BCAST[15:9]) begin
      entry.tbl = TBL_BCAST;
    end else if (addr[15:8] == WIN_TIMEOUT[15:8]) begin
      entry.tbl  = TBL_TIMEOUT;
      entry.port = addr[3+:PORT_W];
    end else begin
      entry.tbl  = TBL_PORT_CTRL;
      entry.port = addr[2+:PORT_W];
    end
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Walk
  // ==========================================================================
  logic   [APB_ADDR_W-1:0] walk_q;
  logic   [APB_ADDR_W-1:0] walk_next;
  entry_t                  walk_entry;
  logic   [APB_ADDR_W-1:0] next_vn_map_row;
  logic   [APB_ADDR_W-1:0] next_vn_inv_row;

  assign walk_entry = entry_of(walk_q);
  assign next_vn_map_row = WIN_VN_MAP + (APB_ADDR_W'(walk_entry.port + 1'b1) << VN_MAP_PORT_LSB);
  assign next_vn_inv_row = WIN_VN_INV + (APB_ADDR_W'(walk_entry.port + 1'b1) << VN_INV_PORT_LSB);

  // Every live entry in register-map order, one per cycle
  always_comb begin
    walk_next = walk_q + APB_ADDR_W'(4);
    unique case (walk_entry.tbl)
      TBL_PORT_CTRL: if (walk_q == LAST_PORT_CTRL) walk_next = WIN_TIMEOUT;
      TBL_TIMEOUT:   if (walk_q == LAST_TIMEOUT) walk_next = WIN_BCAST;
      TBL_BCAST:     if (walk_q == LAST_BCAST) walk_next = WIN_VN_MAP;
      TBL_VN_MAP: begin
        if (32'(walk_entry.vc) == NUM_VCS - 1) begin
          walk_next = next_vn_map_row;
          if (32'(walk_entry.port) == NUM_PORTS - 1) walk_next = FIRST_ROUTE;
        end
      end
      TBL_ROUTE:     if (walk_q == LAST_ROUTE) walk_next = WIN_VN_INV;
      TBL_VN_INV: begin
        if (32'(walk_entry.vn) == NUM_VNS - 1) begin
          walk_next = next_vn_inv_row;
          if (32'(walk_entry.port) == NUM_PORTS - 1) walk_next = WIN_PORT_CTRL;
        end
      end
      default:       walk_next = WIN_PORT_CTRL;
    endcase
  end

  // ==========================================================================
  // Stage 1: read the entry and check its parity
  // ==========================================================================
  logic port_ok_s1;
  logic route_ok_s1;
  logic bad_s1;

  assign port_ok_s1  = 32'(walk_entry.port) < NUM_PORTS;
  assign route_ok_s1 = 32'(walk_entry.route) >= FIRST_LOG_ADDR;

  always_comb begin
    bad_s1 = 1'b0;
    unique case (walk_entry.tbl)
      TBL_PORT_CTRL: begin
        if (port_ok_s1) bad_s1 = ^live_port_ctrl[walk_entry.port];
      end
      TBL_TIMEOUT: begin
        if (port_ok_s1) begin
          bad_s1 = walk_entry.sink ?
              ^{live_timeout[walk_entry.port].sink_parity,
                live_timeout[walk_entry.port].limits.sink_stall} :
              ^{live_timeout[walk_entry.port].src_parity,
                live_timeout[walk_entry.port].limits.src_stall};
        end
      end
      TBL_BCAST: bad_s1 = ^live_bcast[walk_entry.chan];
      TBL_VN_MAP: begin
        if (port_ok_s1) bad_s1 = ^live_vn[walk_entry.port][walk_entry.vc];
      end
      TBL_ROUTE: begin
        if (route_ok_s1) bad_s1 = ^live_route[walk_entry.route];
      end
      TBL_VN_INV: begin
        if (port_ok_s1) bad_s1 = ^live_vn_inv[walk_entry.port][walk_entry.vn];
      end
      default:   ;
    endcase
  end

  // A commit rewrites live entries, so a check that spans one is void and
  // the walk resumes at the oldest entry not yet checked
  logic                  check_valid_s2;
  logic                  check_bad_s2;
  logic [APB_ADDR_W-1:0] check_addr_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= WIN_PORT_CTRL;
    end else if (commit) begin
      if (check_valid_s2) walk_q <= check_addr_s2;
    end else begin
      walk_q <= walk_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_s2 <= 1'b0;
      check_bad_s2   <= 1'b0;
      check_addr_s2  <= '0;
    end else begin
      check_valid_s2 <= !commit;
      check_bad_s2   <= bad_s1;
      check_addr_s2  <= walk_q;
    end
  end

  // ==========================================================================
  // Stage 2: repair
  // ==========================================================================
  entry_t check_entry;
  logic   check_port_ok;
  logic   check_route_ok;
  logic   check_dirty;

  assign check_entry    = entry_of(check_addr_s2);
  assign check_port_ok  = 32'(check_entry.port) < NUM_PORTS;
  assign check_route_ok = 32'(check_entry.route) >= FIRST_LOG_ADDR;

  always_comb begin
    check_dirty = 1'b0;
    unique case (check_entry.tbl)
      TBL_PORT_CTRL: begin
        if (check_port_ok) check_dirty = dirty_port_ctrl[check_entry.port];
      end
      TBL_TIMEOUT: begin
        if (check_port_ok) begin
          check_dirty = check_entry.sink ? dirty_sink_stall[check_entry.port] :
                                           dirty_src_stall[check_entry.port];
        end
      end
      TBL_BCAST: check_dirty = dirty_bcast[check_entry.chan];
      TBL_VN_MAP: begin
        if (check_port_ok) check_dirty = dirty_vn[check_entry.port][check_entry.vc];
      end
      TBL_ROUTE: begin
        if (check_route_ok) check_dirty = dirty_route[check_entry.route];
      end
      TBL_VN_INV: begin
        if (check_port_ok) check_dirty = dirty_vn_inv[check_entry.port][check_entry.vn];
      end
      default:   ;
    endcase
  end

  assign scrub_fix_valid = check_valid_s2 && check_bad_s2 && !commit;
  assign scrub_fix_addr  = check_addr_s2;
  assign scrub_fix_clear = check_dirty;

  // ==========================================================================
  // Result of the last repair
  // ==========================================================================
  logic [   COUNT_W-1:0] count_q;
  logic                  clear_q;
  logic [APB_ADDR_W-1:0] addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      clear_q <= 1'b0;
      addr_q  <= '0;
    end else if (scrub_fix_valid) begin
      if (count_q != '1) count_q <= count_q + 1'b1;
      clear_q <= scrub_fix_clear;
      addr_q  <= scrub_fix_addr;
    end
  end

  assign scrub_info = {count_q, 7'b0, clear_q, addr_q};

endmodule
