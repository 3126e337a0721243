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
    table_e     tbl;
    logic [4:0] port;
    logic       sink;
    logic [6:0] chan;
    logic [2:0] vc;
    logic [7:0] route;
    logic [5:0] vn;
  } entry_t;

  // Entries sit at word addresses
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic entry_t entry_of(logic [APB_ADDR_W-1:0] addr);
    entry_t entry;
    entry       = '0;
    entry.sink  = addr[2];
    entry.chan  = addr[8:2];
    entry.vc    = addr[4:2];
    entry.vn    = addr[7:2];
    entry.route = addr[9:2];
    if (addr[15:12] == WIN_VN_INV[15:12]) begin
      entry.tbl  = TBL_VN_INV;
      entry.port = 5'(addr[11:8]);
    end else if (addr[15:10] == WIN_ROUTE[15:10]) begin
      entry.tbl = TBL_ROUTE;
    end else if (addr[15:10] == WIN_VN_MAP[15:10]) begin
      entry.tbl  = TBL_VN_MAP;
      entry.port = addr[9:5];
    end else if (addr[15:9] == WIN_BCAST[15:9]) begin
      entry.tbl = TBL_BCAST;
    end else if (addr[15:8] == WIN_TIMEOUT[15:8]) begin
      entry.tbl  = TBL_TIMEOUT;
      entry.port = addr[7:3];
    end else begin
      entry.tbl  = TBL_PORT_CTRL;
      entry.port = addr[6:2];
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

  assign walk_entry = entry_of(walk_q);

  // Every live entry in register-map order, one per cycle
  always_comb begin
    walk_next = walk_q + APB_ADDR_W'(4);
    unique case (walk_entry.tbl)
      TBL_PORT_CTRL: if (walk_q == LAST_PORT_CTRL) walk_next = WIN_TIMEOUT;
      TBL_TIMEOUT:   if (walk_q == LAST_TIMEOUT) walk_next = WIN_BCAST;
      TBL_BCAST:     if (walk_q == LAST_BCAST) walk_next = WIN_VN_MAP;
      TBL_VN_MAP: begin
        if (32'(walk_entry.vc) == NUM_VCS - 1) begin
          walk_next = WIN_VN_MAP + APB_ADDR_W'({walk_entry.port + 1'b1, 5'b00000});
          if (32'(walk_entry.port) == NUM_PORTS - 1) walk_next = FIRST_ROUTE;
        end
      end
      TBL_ROUTE:     if (walk_q == LAST_ROUTE) walk_next = WIN_VN_INV;
      TBL_VN_INV: begin
        if (32'(walk_entry.vn) == NUM_VNS - 1) begin
          walk_next = WIN_VN_INV + APB_ADDR_W'({walk_entry.port[3:0] + 1'b1, 8'h00});
          if (32'(walk_entry.port) == NUM_PORTS - 1) walk_next = WIN_PORT_CTRL;
        end
      end
      default:       walk_next = WIN_PORT_CTRL;
    endcase
  end

  // ==========================================================================
  // Stage 1: read the entry and check its parity
  // ==========================================================================
  logic bad_s1;

  always_comb begin
    bad_s1 = 1'b0;
    unique case (walk_entry.tbl)
      TBL_PORT_CTRL: begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (walk_entry.port == 5'(p)) bad_s1 = ^live_port_ctrl[p];
        end
      end
      TBL_TIMEOUT: begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (walk_entry.port == 5'(p)) begin
            bad_s1 = walk_entry.sink ?
                ^{live_timeout[p].sink_parity, live_timeout[p].limits.sink_stall} :
                ^{live_timeout[p].src_parity, live_timeout[p].limits.src_stall};
          end
        end
      end
      TBL_BCAST: begin
        for (int c = 0; c < NUM_BC_CHANS; c++) begin
          if (walk_entry.chan == 7'(c)) bad_s1 = ^live_bcast[c];
        end
      end
      TBL_VN_MAP: begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          for (int v = 0; v < NUM_VCS; v++) begin
            if (walk_entry.port == 5'(p) && walk_entry.vc == 3'(v)) bad_s1 = ^live_vn[p][v];
          end
        end
      end
      TBL_ROUTE: begin
        for (int a = FIRST_LOG_ADDR; a < NUM_LOG_ADDRS; a++) begin
          if (walk_entry.route == 8'(a)) bad_s1 = ^live_route[a];
        end
      end
      TBL_VN_INV: begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          for (int n = 0; n < NUM_VNS; n++) begin
            if (walk_entry.port == 5'(p) && walk_entry.vn == 6'(n)) bad_s1 = ^live_vn_inv[p][n];
          end
        end
      end
      default: ;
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
  logic   check_dirty;

  assign check_entry = entry_of(check_addr_s2);

  always_comb begin
    check_dirty = 1'b0;
    unique case (check_entry.tbl)
      TBL_PORT_CTRL: begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (check_entry.port == 5'(p)) check_dirty = dirty_port_ctrl[p];
        end
      end
      TBL_TIMEOUT: begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (check_entry.port == 5'(p)) begin
            check_dirty = check_entry.sink ? dirty_sink_stall[p] : dirty_src_stall[p];
          end
        end
      end
      TBL_BCAST: begin
        for (int c = 0; c < NUM_BC_CHANS; c++) begin
          if (check_entry.chan == 7'(c)) check_dirty = dirty_bcast[c];
        end
      end
      TBL_VN_MAP: begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          for (int v = 0; v < NUM_VCS; v++) begin
            if (check_entry.port == 5'(p) && check_entry.vc == 3'(v)) begin
              check_dirty = dirty_vn[p][v];
            end
          end
        end
      end
      TBL_ROUTE: begin
        for (int a = FIRST_LOG_ADDR; a < NUM_LOG_ADDRS; a++) begin
          if (check_entry.route == 8'(a)) check_dirty = dirty_route[a];
        end
      end
      TBL_VN_INV: begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          for (int n = 0; n < NUM_VNS; n++) begin
            if (check_entry.port == 5'(p) && check_entry.vn == 6'(n)) begin
              check_dirty = dirty_vn_inv[p][n];
            end
          end
        end
      end
      default: ;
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
