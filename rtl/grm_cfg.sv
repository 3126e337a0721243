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
    output logic           [ COMMIT_CNT_W-1:0]              cfg_commit_cnt,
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

  // ==========================================================================
  // Register port
  // ==========================================================================
  // APB and the in-band engine share one decode. An APB access phase takes
  // it, so an in-band access meeting one waits for the next cycle.
  logic                  inband_cfg_req;
  logic                  inband_cfg_write;
  logic [APB_ADDR_W-1:0] inband_cfg_addr;
  logic [          31:0] inband_cfg_wdata;
  logic                  inband_stat_q;
  logic                  apb_access;
  logic                  inband_turn;

  logic [APB_ADDR_W-1:0] reg_addr;
  logic                  reg_write;
  logic [          31:0] reg_wdata;
  logic [           3:0] reg_strb;

  assign apb_access = psel && penable;
  assign inband_turn = inband_cfg_req && !apb_access && !inband_stat_q;

  assign reg_addr = inband_turn ? inband_cfg_addr : paddr;
  assign reg_write = inband_turn ? inband_cfg_write : pwrite;
  assign reg_wdata = inband_turn ? inband_cfg_wdata : pwdata;
  assign reg_strb = inband_turn ? 4'hF : pstrb;

  // ==========================================================================
  // Address decode
  // ==========================================================================
  logic [APB_ADDR_W-1:0] word_addr;

  assign word_addr = {reg_addr[APB_ADDR_W-1:2], 2'b00};

  logic sel_port_ctrl;
  logic sel_timeout;
  logic sel_bcast;
  logic sel_vn_map;
  logic sel_route;
  logic sel_vn_inv;
  logic sel_counters;

  assign sel_port_ctrl = reg_addr[15:7] == WIN_PORT_CTRL[15:7];
  assign sel_timeout   = reg_addr[15:8] == WIN_TIMEOUT[15:8];
  assign sel_bcast     = reg_addr[15:9] == WIN_BCAST[15:9];
  assign sel_vn_map    = reg_addr[15:10] == WIN_VN_MAP[15:10];
  assign sel_route     = reg_addr[15:10] == WIN_ROUTE[15:10];
  assign sel_vn_inv    = reg_addr[15:12] == WIN_VN_INV[15:12];
  assign sel_counters  = reg_addr[15:12] == WIN_COUNTERS[15:12];

  // Entry range of each window
  logic port_ctrl_mapped;
  logic timeout_mapped;
  logic bcast_mapped;
  logic vn_map_mapped;
  logic route_path_addr;
  logic vn_inv_mapped;

  assign port_ctrl_mapped = 32'(reg_addr[6:2]) < NUM_PORTS;
  assign timeout_mapped   = 32'(reg_addr[7:3]) < NUM_PORTS;
  assign bcast_mapped     = 32'(reg_addr[8:2]) < NUM_BC_CHANS;
  assign vn_map_mapped    = 32'(reg_addr[9:5]) < NUM_PORTS && 32'(reg_addr[4:2]) < NUM_VCS;
  assign route_path_addr  = 32'(reg_addr[9:2]) < FIRST_LOG_ADDR;
  assign vn_inv_mapped    = 32'(reg_addr[11:8]) < NUM_PORTS && 32'(reg_addr[7:2]) < NUM_VNS;

  // Control registers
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

  logic                    mapped;
  logic                    read_only;
  logic                    table_window;
  logic                    forward;
  logic [            31:0] ctrl_rdata;

  always_comb begin
    mapped       = 1'b1;
    read_only    = 1'b0;
    table_window = 1'b0;
    forward      = 1'b0;
    ctrl_rdata   = '0;

    if (sel_counters) begin
      forward = 1'b1;
    end else if (sel_port_ctrl) begin
      table_window = 1'b1;
      mapped       = port_ctrl_mapped;
    end else if (sel_timeout) begin
      table_window = 1'b1;
      mapped       = timeout_mapped;
    end else if (sel_bcast) begin
      table_window = 1'b1;
      mapped       = bcast_mapped;
    end else if (sel_vn_map) begin
      table_window = 1'b1;
      mapped       = vn_map_mapped;
    end else if (sel_route) begin
      table_window = 1'b1;
      mapped       = !(reg_write && route_path_addr);
    end else if (sel_vn_inv) begin
      read_only = 1'b1;
      mapped    = vn_inv_mapped;
    end else begin
      case (word_addr)
        REG_ID: begin
          read_only  = 1'b1;
          ctrl_rdata = GRM_ID_VALUE;
        end
        REG_COMMIT:                   ;
        REG_COMMIT_CNT: begin
          read_only  = 1'b1;
          ctrl_rdata = 32'(commit_cnt);
        end
        REG_STATUS: begin
          read_only                 = 1'b1;
          ctrl_rdata[NUM_PORTS-1:0] = port_up;
          ctrl_rdata[16]            = dirty_any;
        end
        REG_ERROR:                    ctrl_rdata = 32'(error);
        REG_ERROR_ADDR: begin
          read_only  = 1'b1;
          ctrl_rdata = 32'(error_addr);
        end
        REG_IRQ_STATUS, REG_IRQ_MASK: forward = 1'b1;
        REG_MCAST_WAIT:               ctrl_rdata = 32'(mcast_wait);
        REG_TIME_CHAN: begin
          ctrl_rdata[4:0] = time_chan;
          ctrl_rdata[8]   = time_enable;
        end
        REG_TIME_LO: begin
          read_only  = 1'b1;
          ctrl_rdata = bcst_cfg_time[31:0];
        end
        REG_TIME_HI: begin
          read_only  = 1'b1;
          ctrl_rdata = bcst_cfg_time[63:32];
        end
        REG_SCRUB_INFO: begin
          read_only  = 1'b1;
          ctrl_rdata = scrub_info;
        end
        REG_BC_RX0: begin
          read_only  = 1'b1;
          ctrl_rdata = bcst_cfg_rx_msg[31:0];
        end
        REG_BC_RX1: begin
          read_only  = 1'b1;
          ctrl_rdata = bcst_cfg_rx_msg[63:32];
        end
        REG_BC_RX2: begin
          read_only  = 1'b1;
          ctrl_rdata = 32'(bcst_cfg_rx_msg[79:64]);
        end
        REG_BABBLE:                   ctrl_rdata = 32'(bcst_cfg_babble);
        REG_BC_QUIET:                 ctrl_rdata = 32'(bc_quiet);
        REG_BC_TX0:                   ctrl_rdata = bc_tx0;
        REG_BC_TX1:                   ctrl_rdata = bc_tx1;
        REG_BC_TX2:                   ctrl_rdata = 32'(bc_tx2);
        default:                      mapped = 1'b0;
      endcase
    end

    // Only whole-word addresses are mapped
    if (reg_addr[1:0] != 2'b00) begin
      mapped  = 1'b0;
      forward = 1'b0;
    end
  end

  // ==========================================================================
  // Access outcome
  // ==========================================================================
  logic        vn_map_conflict;
  logic        value_illegal;
  logic [31:0] table_rdata;

  logic        reject_addr;
  logic        reject_strobe;
  logic        reject_vn_map;
  logic        reject_value;
  logic        reject;

  assign reject_addr   = !mapped || (reg_write && read_only);
  assign reject_strobe = !reject_addr && reg_write && table_window && reg_strb != 4'hF;
  assign reject_vn_map = !reject_addr && !reject_strobe && reg_write && vn_map_conflict;
  assign reject_value  = !reject_addr && !reject_strobe && reg_write && value_illegal;
  assign reject        = reject_addr || reject_strobe || reject_vn_map || reject_value;

  // The synchronized reset gates PREADY directly, so an access phase held
  // through reset completes in the first cycle after release.
  logic        apb_done;
  logic        apb_stat_turn;
  logic        inband_stat_start;
  logic        inband_stat_busy;
  logic        inband_stat_done;
  logic        local_done;
  logic        local_write;
  logic        stat_reject;
  logic        inband_stat_reject;
  logic [31:0] local_rdata;

  // The counter unit serves one requester at a time. An in-band request
  // keeps it until answered, and an APB access to it waits meanwhile.
  assign inband_stat_start = inband_turn && forward;
  assign inband_stat_busy = inband_stat_start || inband_stat_q;
  assign inband_stat_done = inband_stat_q && stat_cfg_ready;
  assign apb_stat_turn = apb_access && forward && !inband_stat_q;

  assign pready = rst_n && !(apb_access && forward && !(apb_stat_turn && stat_cfg_ready));
  assign apb_done = apb_access && pready;
  assign local_done = (apb_done && !forward) || (inband_turn && !forward);
  assign local_write = local_done && reg_write && !reject;
  assign stat_reject = apb_done && forward && stat_cfg_error;
  assign inband_stat_reject = inband_stat_done && stat_cfg_error;
  assign local_rdata = (table_window || sel_vn_inv) ? table_rdata : ctrl_rdata;

  assign pslverr = apb_done && (forward ? stat_cfg_error : reject);
  assign prdata = forward ? stat_cfg_rdata : local_rdata;

  assign cfg_stat_req = rst_n && (inband_stat_busy || apb_stat_turn);
  assign cfg_stat_write = inband_stat_busy ? inband_cfg_write : pwrite;
  assign cfg_stat_addr = inband_stat_busy ? inband_cfg_addr : paddr;
  assign cfg_stat_wdata = inband_stat_busy ? inband_cfg_wdata : pwdata;
  assign cfg_stat_strb = inband_stat_busy ? 4'hF : pstrb;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inband_stat_q <= 1'b0;
    end else begin
      inband_stat_q <= inband_stat_start || (inband_stat_q && !stat_cfg_ready);
    end
  end

  // ==========================================================================
  // Control registers
  // ==========================================================================
  logic [31:0] lane_mask;
  logic [31:0] ctrl_wdata;
  logic        commit;

  assign lane_mask  = {{8{reg_strb[3]}}, {8{reg_strb[2]}}, {8{reg_strb[1]}}, {8{reg_strb[0]}}};
  assign ctrl_wdata = (ctrl_rdata & ~lane_mask) | (reg_wdata & lane_mask);
  assign commit     = local_write && word_addr == REG_COMMIT && reg_strb[0] && reg_wdata[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_cnt <= '0;
    end else if (commit) begin
      commit_cnt <= commit_cnt + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mcast_wait <= MCAST_WAIT_RESET;
    end else if (local_write && word_addr == REG_MCAST_WAIT) begin
      mcast_wait <= ctrl_wdata[MCAST_WAIT_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_chan   <= '0;
      time_enable <= 1'b0;
    end else if (local_write && word_addr == REG_TIME_CHAN) begin
      time_chan   <= ctrl_wdata[4:0];
      time_enable <= ctrl_wdata[8];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bc_quiet <= '0;
    end else if (local_write && word_addr == REG_BC_QUIET) begin
      bc_quiet <= ctrl_wdata[BC_QUIET_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bc_tx0 <= '0;
      bc_tx1 <= '0;
      bc_tx2 <= '0;
    end else if (local_write) begin
      if (word_addr == REG_BC_TX0) bc_tx0 <= ctrl_wdata;
      if (word_addr == REG_BC_TX1) bc_tx1 <= ctrl_wdata;
      if (word_addr == REG_BC_TX2) bc_tx2 <= ctrl_wdata[15:0];
    end
  end

  // A write to BC_TX2 sends the message, which the broadcast unit reads from
  // these registers in the next cycle. BABBLE bits clear by writing 1.
  assign cfg_bcst_send         = local_write && word_addr == REG_BC_TX2;
  assign cfg_bcst_send_msg     = {bc_tx2, bc_tx1, bc_tx0};
  assign cfg_bcst_babble_clear = (local_write && word_addr == REG_BABBLE) ?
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

    error_clear                  = '0;
    if (local_write && word_addr == REG_ERROR && reg_strb[0]) begin
      error_clear = reg_wdata[NUM_ERR_BITS-1:0];
    end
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
      .clk            (clk),
      .rst_n          (rst_n),
      .sel_port_ctrl  (sel_port_ctrl && port_ctrl_mapped),
      .sel_timeout    (sel_timeout && timeout_mapped),
      .sel_bcast      (sel_bcast && bcast_mapped),
      .sel_vn_map     (sel_vn_map && vn_map_mapped),
      .sel_route      (sel_route),
      .sel_vn_inv     (sel_vn_inv && vn_inv_mapped),
      .word_addr      (reg_addr[11:2]),
      .write_data     (reg_wdata),
      .write_en       (local_write),
      .commit         (commit),
      .read_data      (table_rdata),
      .vn_map_conflict(vn_map_conflict),
      .value_illegal  (value_illegal),
      .dirty_any      (dirty_any),
      .scrub_error    (scrub_error),
      .scrub_info     (scrub_info),
      .cfg_vn_table   (cfg_vn_table),
      .cfg_vn_inv     (cfg_vn_inv),
      .cfg_route      (cfg_route),
      .cfg_timeout    (cfg_timeout),
      .cfg_port_ctrl  (cfg_port_ctrl),
      .cfg_bcast      (cfg_bcast)
  );

  // ==========================================================================
  // In-band engine
  // ==========================================================================
  logic        cfg_inband_ack;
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

  assign cfg_commit_cnt = commit_cnt;
  assign cfg_mcast_wait = mcast_wait;
  assign cfg_time_chan = time_chan;

  assign cfg_bcst_time_enable = time_enable;
  assign cfg_bcst_quiet       = bc_quiet;

endmodule
