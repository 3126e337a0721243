// ============================================================================
// grm_cfg.sv : APB register slave and configuration tables
// ============================================================================

module grm_cfg
  import grm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    // PPROT carries no meaning in this register map
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // Live tables
    output vn_entry_t      [    NUM_PORTS-1:0][NUM_VCS-1:0] cfg_vn_table,
    output vn_inv_entry_t  [    NUM_PORTS-1:0][NUM_VNS-1:0] cfg_vn_inv,
    output route_entry_t   [NUM_LOG_ADDRS-1:0]              cfg_route,
    output timeout_entry_t [    NUM_PORTS-1:0]              cfg_timeout,
    output port_ctrl_t     [    NUM_PORTS-1:0]              cfg_port_ctrl,
    output bcast_entry_t   [ NUM_BC_CHANS-1:0]              cfg_bcast,
    output logic           [ COMMIT_CNT_W-1:0]              cfg_hdr_commit_cnt,
    output logic           [ COMMIT_CNT_W-1:0]              cfg_conn_commit_cnt,
    output logic           [ MCAST_WAIT_W-1:0]              cfg_mcast_wait,
    output logic           [              4:0]              cfg_time_chan,

    // Broadcast registers
    output logic                       cfg_bcst_time_enable,
    output logic    [  BC_QUIET_W-1:0] cfg_bcst_quiet,
    output logic                       cfg_bcst_send,
    output bc_msg_t                    cfg_bcst_send_msg,
    output logic    [   NUM_PORTS-1:0] cfg_bcst_babble_clear,
    input  logic    [   NUM_PORTS-1:0] bcst_cfg_babble,
    input  logic    [BC_PAYLOAD_W-1:0] bcst_cfg_time,
    input  bc_msg_t                    bcst_cfg_rx_msg,

    // Port state and buffer integrity errors
    input logic [NUM_PORTS-1:0] port_up,
    input logic [NUM_PORTS-1:0] ibuf_cfg_integrity_err,

    // Port 0, served by the in-band engine as its codec
    input  link_word_t               txp_cfg_word,
    output logic       [NUM_VCS-1:0] cfg_txp_credit,
    output link_word_t               cfg_rxp_word,
    input  logic       [NUM_VCS-1:0] rxp_cfg_credit,
    output logic                     cfg_rxp_link_up,
    input  logic                     rxp_cfg_port_ready,
    output logic                     cfg_stat_inband_event,

    // Counter and interrupt registers
    output logic                  cfg_stat_req,
    output logic                  cfg_stat_write,
    output logic [APB_ADDR_W-1:0] cfg_stat_addr,
    output logic [          31:0] cfg_stat_wdata,
    output logic [           3:0] cfg_stat_strb,
    output logic                  cfg_stat_error_event,
    input  logic                  stat_cfg_ready,
    input  logic                  stat_cfg_error,
    input  logic [          31:0] stat_cfg_rdata
);

  localparam logic [MCAST_WAIT_W-1:0] MCAST_WAIT_RESET = 16'd64;
  localparam int unsigned MAX_SHARE = 112;

  // ==========================================================================
  // Access decode
  // ==========================================================================
  // Each requester's address is decoded a cycle ahead of its access. APB
  // holds PADDR, PWRITE and PSTRB from the setup phase on, and the in-band
  // engine holds its command until it is answered, so the decode registered
  // in the cycle before is that of the access itself.
  typedef struct packed {
    logic forward;
    logic table_window;
    logic reject_addr;
    logic reject_strobe;
    logic sel_port_ctrl;
    logic sel_timeout;
    logic sel_bcast;
    logic sel_vn_map;
    logic sel_route;
    logic sel_vn_inv;
    logic reject_value;
    logic commit;
  } access_decode_t;

  // The value checks read only the fields they test, and a new ROUTE entry
  // gets its parity when it is written
  // verilator lint_off UNUSEDSIGNAL
  function automatic access_decode_t decode_access(logic [APB_ADDR_W-1:0] addr, logic write,
                                                   logic [3:0] strb, logic [31:0] data);
    access_decode_t decode;
    route_entry_t   route;
    // verilator lint_on UNUSEDSIGNAL
    logic           route_illegal;
    logic           share_illegal;
    logic           mapped;
    logic           read_only;
    logic           in_port_ctrl;
    logic           in_timeout;
    logic           in_bcast;
    logic           in_vn_map;
    logic           in_route;
    logic           in_vn_inv;
    logic           in_counters;
    logic           port_ctrl_mapped;
    logic           timeout_mapped;
    logic           bcast_mapped;
    logic           vn_map_mapped;
    logic           route_path_addr;
    logic           vn_inv_mapped;

    // Windows
    in_port_ctrl     = addr[15:7] == WIN_PORT_CTRL[15:7];
    in_timeout       = addr[15:8] == WIN_TIMEOUT[15:8];
    in_bcast         = addr[15:9] == WIN_BCAST[15:9];
    in_vn_map        = addr[15:10] == WIN_VN_MAP[15:10];
    in_route         = addr[15:10] == WIN_ROUTE[15:10];
    in_vn_inv        = addr[15:12] == WIN_VN_INV[15:12];
    in_counters      = addr[15:12] == WIN_COUNTERS[15:12];

    // Entry range of each window
    port_ctrl_mapped = 32'(addr[6:2]) < NUM_PORTS;
    timeout_mapped   = 32'(addr[7:3]) < NUM_PORTS;
    bcast_mapped     = 32'(addr[8:2]) < NUM_BC_CHANS;
    vn_map_mapped    = 32'(addr[9:5]) < NUM_PORTS && 32'(addr[4:2]) < NUM_VCS;
    route_path_addr  = 32'(addr[9:2]) < FIRST_LOG_ADDR;
    vn_inv_mapped    = 32'(addr[11:8]) < NUM_PORTS && 32'(addr[7:2]) < NUM_VNS;

    decode           = '0;
    mapped           = 1'b1;
    read_only        = 1'b0;

    if (in_counters) begin
      decode.forward = 1'b1;
    end else if (in_port_ctrl) begin
      decode.table_window  = 1'b1;
      decode.sel_port_ctrl = port_ctrl_mapped;
      mapped               = port_ctrl_mapped;
    end else if (in_timeout) begin
      decode.table_window = 1'b1;
      decode.sel_timeout  = timeout_mapped;
      mapped              = timeout_mapped;
    end else if (in_bcast) begin
      decode.table_window = 1'b1;
      decode.sel_bcast    = bcast_mapped;
      mapped              = bcast_mapped;
    end else if (in_vn_map) begin
      decode.table_window = 1'b1;
      decode.sel_vn_map   = vn_map_mapped;
      mapped              = vn_map_mapped;
    end else if (in_route) begin
      decode.table_window = 1'b1;
      decode.sel_route    = 1'b1;
      mapped              = !(write && route_path_addr);
    end else if (in_vn_inv) begin
      decode.sel_vn_inv = vn_inv_mapped;
      read_only         = 1'b1;
      mapped            = vn_inv_mapped;
    end else begin
      unique case ({addr[15:2], 2'b00})
        REG_ID, REG_COMMIT_CNT, REG_STATUS, REG_ERROR_ADDR, REG_TIME_LO, REG_TIME_HI,
        REG_SCRUB_INFO, REG_BC_RX0, REG_BC_RX1, REG_BC_RX2:
        read_only = 1'b1;
        REG_COMMIT, REG_ERROR, REG_MCAST_WAIT, REG_TIME_CHAN, REG_BABBLE, REG_BC_QUIET,
        REG_BC_TX0, REG_BC_TX1, REG_BC_TX2:
        ;
        REG_IRQ_STATUS, REG_IRQ_MASK: decode.forward = 1'b1;
        default: mapped = 1'b0;
      endcase
    end

    // Only whole-word addresses are mapped
    if (addr[1:0] != 2'b00) begin
      mapped         = 1'b0;
      decode.forward = 1'b0;
    end

    // ROUTE and PORT_CTRL values that the datapath cannot take
    route          = '0;
    route.ports    = data[NUM_PORTS-1:0];
    route.mode     = route_mode_e'(data[13:12]);
    route.del_mask = data[16+:NUM_PORTS];
    route_illegal  = route.mode == MODE_RSVD ||
                     (route.mode == MODE_SINGLE && |(route.ports & (route.ports - 1'b1))) ||
                     |(route.del_mask & ~route.ports);
    share_illegal  = 32'(data[8+:SHARE_W]) > MAX_SHARE;

    decode.reject_addr   = !mapped || (write && read_only);
    decode.reject_strobe = !decode.reject_addr && write && decode.table_window && strb != 4'hF;
    decode.reject_value  = !decode.reject_addr && !decode.reject_strobe && write &&
                           ((decode.sel_route && route_illegal) ||
                            (decode.sel_port_ctrl && share_illegal));
    decode.commit        = {addr[15:2], 2'b00} == REG_COMMIT && addr[1:0] == 2'b00 && write &&
                           strb[0] && data[0];
    return decode;
  endfunction

  // ==========================================================================
  // Register port
  // ==========================================================================
  // APB and the in-band engine share one access path. Its owner, decode,
  // address and data for a cycle are chosen and registered in the cycle
  // before, so the tables see flops only. APB holds PADDR, PWRITE, PWDATA and
  // PSTRB from the setup phase on, and an access phase follows every setup
  // phase and every access phase that waits, so the APB's claim on the next
  // cycle is known from PSEL, PENABLE and PREADY. An APB access phase takes
  // the path, so an in-band access meeting one waits for the next cycle.
  logic                  inband_cfg_req;
  logic                  inband_cfg_write;
  logic [APB_ADDR_W-1:0] inband_cfg_addr;
  logic [          31:0] inband_cfg_wdata;
  logic                  cfg_inband_ack;
  logic                  inband_stat_q;
  logic                  inband_decoded_q;
  logic                  apb_access_q;
  logic                  inband_turn;

  logic                  apb_next;
  logic                  inband_pending;
  logic                  inband_stat_next;
  logic                  inband_next;
  logic                  port_next;
  logic [APB_ADDR_W-1:0] next_addr;
  logic                  next_write;
  logic [          31:0] next_wdata;
  logic [           3:0] next_strb;
  access_decode_t        next_decode;

  // The entry selects and the commit act through the strobes decoded a
  // cycle ahead, so only the outcome fields are read from this copy
  /* verilator lint_off UNUSEDSIGNAL */
  access_decode_t        access_decode;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [APB_ADDR_W-1:0] reg_addr;
  logic                  reg_write;
  logic [          31:0] reg_wdata;
  logic [           3:0] reg_strb;

  logic                  pready_int;
  logic                  stat_start;
  logic                  inband_stat_start;

  // Owner of the next cycle
  assign apb_next         = psel && (!penable || !pready_int);
  assign inband_pending   = inband_cfg_req && !cfg_inband_ack;
  assign inband_stat_next = (stat_start || stat_cfg_ready) ? inband_stat_start : inband_stat_q;
  assign inband_next      = inband_pending && !apb_next && !inband_stat_next;
  assign port_next        = apb_next || inband_next;

  assign next_addr        = inband_next ? inband_cfg_addr : paddr;
  assign next_write       = inband_next ? inband_cfg_write : pwrite;
  assign next_wdata       = inband_next ? inband_cfg_wdata : pwdata;
  assign next_strb        = inband_next ? 4'hF : pstrb;
  assign next_decode      = decode_access(next_addr, next_write, next_strb, next_wdata);

  // An in-band command takes its turn from the cycle after it is raised
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_access_q     <= 1'b0;
      inband_decoded_q <= 1'b0;
    end else begin
      apb_access_q     <= apb_next;
      inband_decoded_q <= inband_pending;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_decode <= '0;
      reg_addr      <= '0;
      reg_write     <= 1'b0;
      reg_wdata     <= '0;
      reg_strb      <= '0;
    end else if (port_next) begin
      access_decode <= next_decode;
      reg_addr      <= next_addr;
      reg_write     <= next_write;
      reg_wdata     <= next_wdata;
      reg_strb      <= next_strb;
    end
  end

  assign inband_turn = inband_decoded_q && !apb_access_q && !inband_stat_q;

  // ==========================================================================
  // Strobes of the next access
  // ==========================================================================
  // A local access completes in the cycle it owns the path, so its table and
  // register writes are decoded into strobes a cycle ahead. The VN_MAP rule
  // alone is checked in the write's own cycle, because it reads the shadow
  // table, which the access before may have changed.
  logic                  next_local;
  logic                  next_accept;
  logic [APB_ADDR_W-1:0] next_word_addr;

  assign next_local     = port_next && !next_decode.forward;
  assign next_accept    = next_local && next_write && !next_decode.reject_addr &&
                          !next_decode.reject_strobe && !next_decode.reject_value;
  assign next_word_addr = {next_addr[APB_ADDR_W-1:2], 2'b00};

  logic commit;
  logic mcast_wait_write_q;
  logic time_chan_write_q;
  logic bc_quiet_write_q;
  logic bc_tx0_write_q;
  logic bc_tx1_write_q;
  logic bc_tx2_write_q;
  logic babble_write_q;
  logic error_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit             <= 1'b0;
      mcast_wait_write_q <= 1'b0;
      time_chan_write_q  <= 1'b0;
      bc_quiet_write_q   <= 1'b0;
      bc_tx0_write_q     <= 1'b0;
      bc_tx1_write_q     <= 1'b0;
      bc_tx2_write_q     <= 1'b0;
      babble_write_q     <= 1'b0;
      error_write_q      <= 1'b0;
    end else begin
      commit             <= next_local && next_decode.commit;
      mcast_wait_write_q <= next_accept && next_word_addr == REG_MCAST_WAIT;
      time_chan_write_q  <= next_accept && next_word_addr == REG_TIME_CHAN;
      bc_quiet_write_q   <= next_accept && next_word_addr == REG_BC_QUIET;
      bc_tx0_write_q     <= next_accept && next_word_addr == REG_BC_TX0;
      bc_tx1_write_q     <= next_accept && next_word_addr == REG_BC_TX1;
      bc_tx2_write_q     <= next_accept && next_word_addr == REG_BC_TX2;
      babble_write_q     <= next_accept && next_word_addr == REG_BABBLE;
      error_write_q      <= next_accept && next_word_addr == REG_ERROR && next_strb[0];
    end
  end

  // ==========================================================================
  // Control register read
  // ==========================================================================
  logic [APB_ADDR_W-1:0] word_addr;

  assign word_addr = {reg_addr[APB_ADDR_W-1:2], 2'b00};

  logic [COMMIT_CNT_W-1:0] commit_cnt;
  logic [MCAST_WAIT_W-1:0] mcast_wait;
  logic [             4:0] time_chan;
  logic                    time_enable;
  logic [  BC_QUIET_W-1:0] bc_quiet;
  logic [            31:0] bc_tx0;
  logic [            31:0] bc_tx1;
  logic [            15:0] bc_tx2;
  logic [NUM_ERR_BITS-1:0] error;
  logic [  APB_ADDR_W-1:0] error_addr;
  logic                    dirty_any;
  logic [            31:0] scrub_info;
  logic                    scrub_error;
  logic                    inband_refused;

  logic                    forward;
  logic [            31:0] ctrl_rdata;

  assign forward = access_decode.forward;

  always_comb begin
    ctrl_rdata = '0;
    unique case (word_addr)
      REG_ID:         ctrl_rdata = GRM_ID_VALUE;
      REG_COMMIT_CNT: ctrl_rdata = 32'(commit_cnt);
      REG_STATUS: begin
        ctrl_rdata[NUM_PORTS-1:0] = port_up;
        ctrl_rdata[16]            = dirty_any;
      end
      REG_ERROR:      ctrl_rdata = 32'(error);
      REG_ERROR_ADDR: ctrl_rdata = 32'(error_addr);
      REG_MCAST_WAIT: ctrl_rdata = 32'(mcast_wait);
      REG_TIME_CHAN: begin
        ctrl_rdata[4:0] = time_chan;
        ctrl_rdata[8]   = time_enable;
      end
      REG_TIME_LO:    ctrl_rdata = bcst_cfg_time[31:0];
      REG_TIME_HI:    ctrl_rdata = bcst_cfg_time[63:32];
      REG_SCRUB_INFO: ctrl_rdata = scrub_info;
      REG_BC_RX0:     ctrl_rdata = bcst_cfg_rx_msg[31:0];
      REG_BC_RX1:     ctrl_rdata = bcst_cfg_rx_msg[63:32];
      REG_BC_RX2:     ctrl_rdata = 32'(bcst_cfg_rx_msg[79:64]);
      REG_BABBLE:     ctrl_rdata = 32'(bcst_cfg_babble);
      REG_BC_QUIET:   ctrl_rdata = 32'(bc_quiet);
      REG_BC_TX0:     ctrl_rdata = bc_tx0;
      REG_BC_TX1:     ctrl_rdata = bc_tx1;
      REG_BC_TX2:     ctrl_rdata = 32'(bc_tx2);
      default:        ;
    endcase
  end

  // ==========================================================================
  // Access outcome
  // ==========================================================================
  logic        vn_map_conflict;
  logic [31:0] table_rdata;

  logic        reject_addr;
  logic        reject_strobe;
  logic        reject_vn_map;
  logic        reject_value;
  logic        reject;

  assign reject_addr   = access_decode.reject_addr;
  assign reject_strobe = access_decode.reject_strobe;
  assign reject_vn_map = !reject_addr && !reject_strobe && reg_write && vn_map_conflict;
  assign reject_value  = access_decode.reject_value;
  assign reject        = reject_addr || reject_strobe || reject_vn_map || reject_value;

  // PREADY rises in the first cycle after reset release, from a flop rather
  // than from rst_n, so that reset stays off the data paths.
  logic        apb_ready_q;
  logic        apb_done;
  logic        apb_stat_start;
  logic        apb_stat_done;
  logic        inband_stat_done;
  logic        stat_busy_q;
  logic        local_done;
  logic        stat_reject;
  logic        inband_stat_reject;
  logic [31:0] local_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_ready_q <= 1'b0;
    end else begin
      apb_ready_q <= 1'b1;
    end
  end

  // The counter unit serves one requester at a time, from a registered
  // request that is held until its answer. An in-band request keeps it until
  // answered, and an APB access to it waits meanwhile.
  assign apb_stat_start    = apb_access_q && forward && !stat_busy_q;
  assign inband_stat_start = inband_turn && forward && !stat_busy_q;
  assign stat_start        = apb_stat_start || inband_stat_start;
  assign apb_stat_done     = stat_busy_q && !inband_stat_q && stat_cfg_ready;
  assign inband_stat_done  = stat_busy_q && inband_stat_q && stat_cfg_ready;

  assign pready_int = apb_ready_q && !(apb_access_q && forward && !apb_stat_done);
  assign apb_done = apb_access_q && pready_int;
  assign local_done = (apb_done && !forward) || (inband_turn && !forward);
  assign stat_reject = apb_done && forward && stat_cfg_error;
  assign inband_stat_reject = inband_stat_done && stat_cfg_error;
  assign local_rdata = (access_decode.table_window || access_decode.sel_vn_inv) ?
                       table_rdata : ctrl_rdata;

  assign pready  = pready_int;
  assign pslverr = apb_done && (forward ? stat_cfg_error : reject);
  assign prdata  = forward ? stat_cfg_rdata : local_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_busy_q   <= 1'b0;
      inband_stat_q <= 1'b0;
    end else if (stat_start || stat_cfg_ready) begin
      stat_busy_q   <= stat_start;
      inband_stat_q <= inband_stat_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_stat_write <= 1'b0;
      cfg_stat_addr  <= '0;
      cfg_stat_wdata <= '0;
      cfg_stat_strb  <= '0;
    end else if (stat_start) begin
      cfg_stat_write <= reg_write;
      cfg_stat_addr  <= reg_addr;
      cfg_stat_wdata <= reg_wdata;
      cfg_stat_strb  <= reg_strb;
    end
  end

  assign cfg_stat_req = stat_busy_q;

  // ==========================================================================
  // Control registers
  // ==========================================================================
  logic [31:0] lane_mask;
  logic [31:0] ctrl_wdata;

  assign lane_mask  = {{8{reg_strb[3]}}, {8{reg_strb[2]}}, {8{reg_strb[1]}}, {8{reg_strb[0]}}};
  assign ctrl_wdata = (ctrl_rdata & ~lane_mask) | (reg_wdata & lane_mask);

  // Commit count and its copies
  // The lookup and the allocator each read the count from a copy of their
  // own, loaded with commit_cnt. The copies sit in modules of their own so
  // that synthesis does not merge them back into one driver.
  logic [COMMIT_CNT_W-1:0] commit_cnt_next;
  logic [COMMIT_CNT_W-1:0] hdr_commit_cnt_q;
  logic [COMMIT_CNT_W-1:0] conn_commit_cnt_q;

  assign commit_cnt_next = commit_cnt + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_cnt <= '0;
    end else if (commit) begin
      commit_cnt <= commit_cnt_next;
    end
  end

  grm_copy_reg #(
      .WIDTH(COMMIT_CNT_W)
  ) u_hdr_commit_cnt (
      .clk        (clk),
      .rst_n      (rst_n),
      .copy_enable(commit),
      .copy_d     (commit_cnt_next),
      .copy_q     (hdr_commit_cnt_q)
  );

  grm_copy_reg #(
      .WIDTH(COMMIT_CNT_W)
  ) u_conn_commit_cnt (
      .clk        (clk),
      .rst_n      (rst_n),
      .copy_enable(commit),
      .copy_d     (commit_cnt_next),
      .copy_q     (conn_commit_cnt_q)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mcast_wait <= MCAST_WAIT_RESET;
    end else if (mcast_wait_write_q) begin
      mcast_wait <= ctrl_wdata[MCAST_WAIT_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_chan   <= '0;
      time_enable <= 1'b0;
    end else if (time_chan_write_q) begin
      time_chan   <= ctrl_wdata[4:0];
      time_enable <= ctrl_wdata[8];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bc_quiet <= '0;
    end else if (bc_quiet_write_q) begin
      bc_quiet <= ctrl_wdata[BC_QUIET_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bc_tx0 <= '0;
      bc_tx1 <= '0;
      bc_tx2 <= '0;
    end else begin
      if (bc_tx0_write_q) bc_tx0 <= ctrl_wdata;
      if (bc_tx1_write_q) bc_tx1 <= ctrl_wdata;
      if (bc_tx2_write_q) bc_tx2 <= ctrl_wdata[15:0];
    end
  end

  // A write to BC_TX2 sends the message, which the broadcast unit reads from
  // these registers in the next cycle
  assign cfg_bcst_send     = bc_tx2_write_q;
  assign cfg_bcst_send_msg = {bc_tx2, bc_tx1, bc_tx0};

  // BABBLE bits clear by writing 1. The clear is driven in the cycle the
  // write completes, so that a babble found in that cycle meets it in the
  // broadcast unit and keeps its bit. It is a gate past the write strobe and
  // the data flops.
  assign cfg_bcst_babble_clear = babble_write_q ?
                                 reg_wdata[NUM_PORTS-1:0] & lane_mask[NUM_PORTS-1:0] : '0;

  // ==========================================================================
  // Error status
  // ==========================================================================
  logic [NUM_ERR_BITS-1:0] error_set;
  logic [NUM_ERR_BITS-1:0] error_clear;

  always_comb begin
    error_set                    = '0;
    error_set[ERR_VN_MAP_REJECT] = local_done && reject_vn_map;
    error_set[ERR_ROUTE_REJECT]  = local_done && reject_value;
    error_set[ERR_STROBE_REJECT] = local_done && reject_strobe;
    error_set[ERR_ADDR_REJECT]   = (local_done && reject_addr) || stat_reject || inband_stat_reject;
    error_set[ERR_INTEGRITY]     = |ibuf_cfg_integrity_err;
    error_set[ERR_SCRUB]         = scrub_error;
    error_set[ERR_INBAND]        = inband_refused;

    error_clear                  = error_write_q ? reg_wdata[NUM_ERR_BITS-1:0] : '0;
  end

  // A new error wins over a clear in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error <= '0;
    end else if (|error_set || |error_clear) begin
      error <= (error & ~error_clear) | error_set;
    end
  end

  // Interrupt on every newly set error bit, and on every scrubber repair
  // and refused command packet even while their bit is still set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_stat_error_event <= 1'b0;
    end else begin
      cfg_stat_error_event <= |(error_set & ~error) || scrub_error || inband_refused;
    end
  end

  // An in-band rejection from the counter unit is the later of two in one
  // cycle, because the APB access meeting it was served first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_addr <= '0;
    end else if (inband_stat_reject) begin
      error_addr <= inband_cfg_addr;
    end else if ((local_done && reject) || stat_reject) begin
      error_addr <= reg_addr;
    end
  end

  // ==========================================================================
  // Tables
  // ==========================================================================
  grm_cfg_tables u_tables (
      .clk               (clk),
      .rst_n             (rst_n),
      .next_sel_port_ctrl(port_next && next_decode.sel_port_ctrl),
      .next_sel_timeout  (port_next && next_decode.sel_timeout),
      .next_sel_bcast    (port_next && next_decode.sel_bcast),
      .next_sel_vn_map   (port_next && next_decode.sel_vn_map),
      .next_sel_route    (port_next && next_decode.sel_route),
      .next_sel_vn_inv   (port_next && next_decode.sel_vn_inv),
      .next_word_addr    (next_addr[11:2]),
      .next_write_data   (next_wdata),
      .next_write        (next_accept),
      .next_commit       (next_local && next_decode.commit),
      .commit            (commit),
      .read_data         (table_rdata),
      .vn_map_conflict   (vn_map_conflict),
      .dirty_any         (dirty_any),
      .scrub_error       (scrub_error),
      .scrub_info        (scrub_info),
      .cfg_vn_table      (cfg_vn_table),
      .cfg_vn_inv        (cfg_vn_inv),
      .cfg_route         (cfg_route),
      .cfg_timeout       (cfg_timeout),
      .cfg_port_ctrl     (cfg_port_ctrl),
      .cfg_bcast         (cfg_bcast)
  );

  // ==========================================================================
  // In-band engine
  // ==========================================================================
  logic        cfg_inband_error;
  logic [31:0] cfg_inband_rdata;

  assign cfg_inband_ack   = (inband_turn && !forward) || inband_stat_done;
  assign cfg_inband_error = inband_stat_done ? stat_cfg_error : reject;
  assign cfg_inband_rdata = inband_stat_done ? stat_cfg_rdata : local_rdata;

  grm_cfg_inband u_inband (
      .clk               (clk),
      .rst_n             (rst_n),
      .txp_cfg_word      (txp_cfg_word),
      .cfg_txp_credit    (cfg_txp_credit),
      .cfg_rxp_word      (cfg_rxp_word),
      .rxp_cfg_credit    (rxp_cfg_credit),
      .cfg_rxp_link_up   (cfg_rxp_link_up),
      .rxp_cfg_port_ready(rxp_cfg_port_ready),
      .rxp_cfg_port_up   (port_up[CFG_PORT]),
      .inband_cfg_req    (inband_cfg_req),
      .inband_cfg_write  (inband_cfg_write),
      .inband_cfg_addr   (inband_cfg_addr),
      .inband_cfg_wdata  (inband_cfg_wdata),
      .cfg_inband_ack    (cfg_inband_ack),
      .cfg_inband_error  (cfg_inband_error),
      .cfg_inband_rdata  (cfg_inband_rdata),
      .inband_cfg_refused(inband_refused)
  );

  assign cfg_stat_inband_event = inband_refused;

  assign cfg_hdr_commit_cnt  = hdr_commit_cnt_q;
  assign cfg_conn_commit_cnt = conn_commit_cnt_q;
  assign cfg_mcast_wait = mcast_wait;
  assign cfg_time_chan = time_chan;

  assign cfg_bcst_time_enable = time_enable;
  assign cfg_bcst_quiet       = bc_quiet;

endmodule
