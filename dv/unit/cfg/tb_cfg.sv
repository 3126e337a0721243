// ============================================================================
// tb_cfg.sv : grm_cfg unit test against a register model
// ============================================================================

module tb_cfg;
  import grm_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned RANDOM_OPS = 6000;

  // ==========================================================================
  // Clock, reset and the unit
  // ==========================================================================
  logic clk;
  // rst_n starts high, so that the first reset is a falling edge that the
  // asynchronous resets of the unit see
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  logic                                            psel;
  logic                                            penable;
  logic                                            pwrite;
  logic           [   APB_ADDR_W-1:0]              paddr;
  logic           [             31:0]              pwdata;
  logic           [              3:0]              pstrb;
  logic           [              2:0]              pprot;
  logic           [             31:0]              prdata;
  logic                                            pready;
  logic                                            pslverr;

  vn_entry_t      [    NUM_PORTS-1:0][NUM_VCS-1:0] cfg_vn_table;
  vn_inv_entry_t  [    NUM_PORTS-1:0][NUM_VNS-1:0] cfg_vn_inv;
  route_entry_t   [NUM_LOG_ADDRS-1:0]              cfg_route;
  timeout_entry_t [    NUM_PORTS-1:0]              cfg_timeout;
  port_ctrl_t     [    NUM_PORTS-1:0]              cfg_port_ctrl;
  bcast_entry_t   [ NUM_BC_CHANS-1:0]              cfg_bcast;
  logic           [ COMMIT_CNT_W-1:0]              cfg_hdr_commit_cnt;
  logic           [ COMMIT_CNT_W-1:0]              cfg_conn_commit_cnt;
  logic           [ MCAST_WAIT_W-1:0]              cfg_mcast_wait;
  logic           [              4:0]              cfg_time_chan;
  logic                                            cfg_bcst_time_enable;
  logic           [   BC_QUIET_W-1:0]              cfg_bcst_quiet;
  logic                                            cfg_bcst_send;
  bc_msg_t                                         cfg_bcst_send_msg;
  logic           [    NUM_PORTS-1:0]              cfg_bcst_babble_clear;
  logic           [    NUM_PORTS-1:0]              bcst_cfg_babble;
  logic           [ BC_PAYLOAD_W-1:0]              bcst_cfg_time;
  bc_msg_t                                         bcst_cfg_rx_msg;
  logic           [    NUM_PORTS-1:0]              ibuf_cfg_integrity_err;
  logic           [    NUM_PORTS-1:0]              integrity_pulse;
  logic           [    NUM_PORTS-1:0]              integrity_race;
  logic           [    NUM_PORTS-1:0]              babble_random;
  logic           [    NUM_PORTS-1:0]              babble_flag_q;

  logic                                            cfg_stat_req;
  logic                                            cfg_stat_write;
  logic           [   APB_ADDR_W-1:0]              cfg_stat_addr;
  logic           [             31:0]              cfg_stat_wdata;
  logic           [              3:0]              cfg_stat_strb;
  logic                                            cfg_stat_error_event;
  logic                                            stat_cfg_ready;
  logic                                            stat_cfg_error;
  logic           [             31:0]              stat_cfg_rdata;

  logic           [    NUM_PORTS-1:0]              port_up;
  link_word_t                                      txp_cfg_word;
  logic           [      NUM_VCS-1:0]              cfg_txp_credit;
  link_word_t                                      cfg_rxp_word;
  logic           [      NUM_VCS-1:0]              rxp_cfg_credit;
  logic                                            cfg_rxp_link_up;
  logic                                            cfg_stat_inband_event;

  grm_cfg u_cfg (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .psel                  (psel),
      .penable               (penable),
      .pwrite                (pwrite),
      .paddr                 (paddr),
      .pwdata                (pwdata),
      .pstrb                 (pstrb),
      .pprot                 (pprot),
      .prdata                (prdata),
      .pready                (pready),
      .pslverr               (pslverr),
      .cfg_vn_table          (cfg_vn_table),
      .cfg_vn_inv            (cfg_vn_inv),
      .cfg_route             (cfg_route),
      .cfg_timeout           (cfg_timeout),
      .cfg_port_ctrl         (cfg_port_ctrl),
      .cfg_bcast             (cfg_bcast),
      .cfg_hdr_commit_cnt    (cfg_hdr_commit_cnt),
      .cfg_conn_commit_cnt   (cfg_conn_commit_cnt),
      .cfg_mcast_wait        (cfg_mcast_wait),
      .cfg_time_chan         (cfg_time_chan),
      .cfg_bcst_time_enable  (cfg_bcst_time_enable),
      .cfg_bcst_quiet        (cfg_bcst_quiet),
      .cfg_bcst_send         (cfg_bcst_send),
      .cfg_bcst_send_msg     (cfg_bcst_send_msg),
      .cfg_bcst_babble_clear (cfg_bcst_babble_clear),
      .bcst_cfg_babble       (bcst_cfg_babble),
      .bcst_cfg_time         (bcst_cfg_time),
      .bcst_cfg_rx_msg       (bcst_cfg_rx_msg),
      .port_up               (port_up),
      .ibuf_cfg_integrity_err(ibuf_cfg_integrity_err),
      .txp_cfg_word          (txp_cfg_word),
      .cfg_txp_credit        (cfg_txp_credit),
      .cfg_rxp_word          (cfg_rxp_word),
      .rxp_cfg_credit        (rxp_cfg_credit),
      .cfg_rxp_link_up       (cfg_rxp_link_up),
      .rxp_cfg_port_ready    (port_up[0]),
      .cfg_stat_inband_event (cfg_stat_inband_event),
      .cfg_stat_req          (cfg_stat_req),
      .cfg_stat_write        (cfg_stat_write),
      .cfg_stat_addr         (cfg_stat_addr),
      .cfg_stat_wdata        (cfg_stat_wdata),
      .cfg_stat_strb         (cfg_stat_strb),
      .cfg_stat_error_event  (cfg_stat_error_event),
      .stat_cfg_ready        (stat_cfg_ready),
      .stat_cfg_error        (stat_cfg_error),
      .stat_cfg_rdata        (stat_cfg_rdata)
  );

  // ==========================================================================
  // Counter unit stand-in
  // ==========================================================================
  // Read data and error are functions of the request, so the register model
  // predicts them. The answer comes one to five cycles after the request and
  // the requester must hold the request until then.
  function automatic bit stat_error_of(bit [15:0] addr, bit write);
    return write ? addr[2] ^ addr[3] ^ addr[9] : addr[4] & addr[5];
  endfunction

  bit                 port0_up = 1'b0;
  bit                 stat_slow = 1'b0;
  logic               apb_fwd_phase;
  int unsigned        stat_delay = 0;
  int unsigned        stat_wait = 0;
  bit                 stat_busy = 1'b0;
  bit          [15:0] stat_addr_held;
  bit                 stat_write_held;
  bit          [31:0] stat_wdata_held;

  assign stat_cfg_rdata = {~stat_addr_held, stat_addr_held};
  assign stat_cfg_error = stat_error_of(stat_addr_held, stat_write_held);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_cfg_ready <= 1'b0;
      stat_busy      <= 1'b0;
    end else if (stat_cfg_ready) begin
      stat_cfg_ready <= 1'b0;
      stat_busy      <= 1'b0;
    end else if (stat_busy) begin
      if (!cfg_stat_req || cfg_stat_addr !== stat_addr_held || cfg_stat_write !== stat_write_held ||
          (stat_write_held && cfg_stat_wdata !== stat_wdata_held)) begin
        $fatal(1, "counter unit request dropped or changed before its answer");
      end
      if (stat_wait == stat_delay) stat_cfg_ready <= 1'b1;
      stat_wait++;
    end else if (cfg_stat_req) begin
      if (cfg_stat_write && cfg_stat_strb !== 4'hF && !apb_fwd_phase) begin
        $fatal(1, "in-band counter unit write without a full strobe");
      end
      stat_busy       <= 1'b1;
      stat_addr_held  <= cfg_stat_addr;
      stat_write_held <= cfg_stat_write;
      stat_wdata_held <= cfg_stat_wdata;
      stat_wait  = 0;
      stat_delay = $urandom_range(0, stat_slow ? 12 : 3);
    end
  end

  // ==========================================================================
  // Flag stand-ins for the clear races
  // ==========================================================================
  // A race case places a babble detection or an integrity error in one cycle
  // of an APB write that clears the flag: the cycle in which the write
  // completes, or its setup cycle, after which the flag reads 1 when the
  // write completes. The BABBLE stand-in keeps a detection that meets a
  // clear, as the broadcast unit does.
  typedef enum logic [1:0] {
    RACE_OFF,
    RACE_SETUP,
    RACE_DONE
  } race_e;

  race_e                babble_race = RACE_OFF;
  race_e                error_race = RACE_OFF;
  logic [NUM_PORTS-1:0] babble_race_mask = '0;
  logic                 error_race_cycle;

  assign error_race_cycle = psel && pwrite && {paddr[15:2], 2'b00} == 16'h0010 &&
                            ((error_race == RACE_SETUP && !penable) ||
                             (error_race == RACE_DONE && penable && pready));
  assign integrity_race = error_race_cycle ? 10'h040 : '0;
  assign ibuf_cfg_integrity_err = integrity_pulse | integrity_race;
  assign bcst_cfg_babble = (babble_race != RACE_OFF) ? babble_flag_q : babble_random;

  always @(posedge clk) begin
    logic                 race_cycle;
    logic [NUM_PORTS-1:0] set;

    race_cycle = psel && pwrite && {paddr[15:2], 2'b00} == 16'h0034 &&
                 ((babble_race == RACE_SETUP && !penable) ||
                  (babble_race == RACE_DONE && penable && pready));
    set        = race_cycle ? babble_race_mask : '0;
    if (babble_race == RACE_OFF) begin
      babble_flag_q <= '0;
    end else begin
      babble_flag_q <= (babble_flag_q & ~cfg_bcst_babble_clear) | set;
    end
  end

  // ==========================================================================
  // Register model
  // ==========================================================================
  // The model takes register words apart one field at a time, so most of
  // their bits go unread in any one function.
  /* verilator lint_off UNUSEDSIGNAL */
  localparam int unsigned NP = 10;
  localparam int unsigned NV = 8;
  localparam int unsigned NN = 64;
  localparam int unsigned NC = 32;

  localparam bit [31:0] MASK_PORT_CTRL = 32'h0000_7F01;
  localparam bit [31:0] MASK_TIMEOUT = 32'h000F_FFFF;
  localparam bit [31:0] MASK_BCAST = 32'h03FF_FF01;
  localparam bit [31:0] MASK_VN_MAP = 32'h0000_013F;
  localparam bit [31:0] MASK_ROUTE = 32'h03FF_33FF;

  bit [31:0] m_port_ctrl  [ NP];
  bit [31:0] m_timeout    [ NP] [ 2];
  bit [31:0] m_bcast      [ NC];
  bit [31:0] m_vn_map     [ NP] [NV];
  bit [31:0] m_route      [256];

  bit        d_port_ctrl  [ NP];
  bit        d_timeout    [ NP] [ 2];
  bit        d_bcast      [ NC];
  bit        d_vn_map     [ NP] [NV];
  bit        d_route      [256];

  bit [31:0] l_port_ctrl  [ NP];
  bit [31:0] l_timeout    [ NP] [ 2];
  bit [31:0] l_bcast      [ NC];
  bit [31:0] l_vn_map     [ NP] [NV];
  bit [31:0] l_route      [256];

  // The live inverse is kept apart, because the scrubber can clear one of
  // its entries alone
  bit [31:0] l_inv        [ NP] [NN];
  bit        d_inv        [ NP] [NN];
  bit [31:0] m_scrub_info;

  bit [31:0] m_commit_cnt;
  bit [31:0] m_error;
  bit [31:0] m_error_addr;
  bit [31:0] m_mcast_wait;
  bit [31:0] m_time_chan;
  bit [31:0] m_bc_quiet;
  bit [31:0] m_bc_tx      [  3];

  function automatic void model_reset();
    for (int p = 0; p < NP; p++) begin
      m_port_ctrl[p] = 32'h0000_7001;
      d_port_ctrl[p] = 1'b0;
      for (int s = 0; s < 2; s++) begin
        m_timeout[p][s] = '0;
        d_timeout[p][s] = 1'b0;
      end
      for (int v = 0; v < NV; v++) begin
        m_vn_map[p][v] = 32'h100 | v;
        d_vn_map[p][v] = 1'b0;
      end
    end
    for (int c = 0; c < NC; c++) begin
      m_bcast[c] = '0;
      d_bcast[c] = 1'b0;
    end
    for (int a = 0; a < 256; a++) begin
      m_route[a] = '0;
      d_route[a] = 1'b0;
    end
    l_port_ctrl = m_port_ctrl;
    l_timeout   = m_timeout;
    l_bcast     = m_bcast;
    l_vn_map    = m_vn_map;
    for (int p = 0; p < NP; p++) begin
      for (int n = 0; n < NN; n++) begin
        l_inv[p][n] = n < NV ? 32'h100 | n : 0;
        d_inv[p][n] = 1'b0;
      end
    end
    m_scrub_info = 0;
    l_route      = m_route;
    m_commit_cnt = 0;
    m_error      = 0;
    m_error_addr = 0;
    m_mcast_wait = 64;
    m_time_chan  = 0;
    m_bc_quiet   = 0;
    m_bc_tx      = '{default: 0};
  endfunction

  function automatic bit any_dirty();
    bit dirty = 1'b0;
    for (int p = 0; p < NP; p++) begin
      dirty |= d_port_ctrl[p] | d_timeout[p][0] | d_timeout[p][1];
      for (int v = 0; v < NV; v++) dirty |= d_vn_map[p][v];
    end
    for (int c = 0; c < NC; c++) dirty |= d_bcast[c];
    for (int a = 0; a < 256; a++) dirty |= d_route[a];
    return dirty;
  endfunction

  function automatic void model_commit();
    for (int p = 0; p < NP; p++) begin
      if (d_port_ctrl[p]) l_port_ctrl[p] = m_port_ctrl[p];
      d_port_ctrl[p] = 1'b0;
      for (int s = 0; s < 2; s++) begin
        if (d_timeout[p][s]) l_timeout[p][s] = m_timeout[p][s];
        d_timeout[p][s] = 1'b0;
      end
      for (int v = 0; v < NV; v++) begin
        if (d_vn_map[p][v]) l_vn_map[p][v] = m_vn_map[p][v];
        d_vn_map[p][v] = 1'b0;
      end
      for (int n = 0; n < NN; n++) begin
        if (d_inv[p][n]) l_inv[p][n] = inv_word(p, n);
        d_inv[p][n] = 1'b0;
      end
    end
    for (int c = 0; c < NC; c++) begin
      if (d_bcast[c]) l_bcast[c] = m_bcast[c];
      d_bcast[c] = 1'b0;
    end
    for (int a = 0; a < 256; a++) begin
      if (d_route[a]) l_route[a] = m_route[a];
      d_route[a] = 1'b0;
    end
    m_commit_cnt = (m_commit_cnt + 1) & 32'hFFFF;
  endfunction

  // The shadow inverse is derived from the shadow VN table
  function automatic bit [31:0] inv_word(int p, int n);
    for (int v = 0; v < NV; v++) begin
      bit [31:0] word = m_vn_map[p][v];
      if (word[8] && 32'(word[5:0]) == n) return 32'h100 | v;
    end
    return 0;
  endfunction

  function automatic bit route_illegal(bit [31:0] word);
    bit [9:0] ports = word[9:0];
    bit [1:0] mode = word[13:12];
    bit [9:0] del = word[25:16];
    return mode == 3 || (mode == 0 && $countones(ports) > 1) || (del & ~ports) != 0;
  endfunction

  function automatic bit [31:0] lanes(bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic bit is_forwarded(bit [15:0] addr);
    bit [15:0] a = {addr[15:2], 2'b00};
    return (a >= 16'h2000 && a <= 16'h2FFC) || a == 16'h0018 || a == 16'h001C;
  endfunction

  // One APB access: expected read data and error, and the state change
  function automatic void model_access(input bit write, input bit [15:0] addr,
                                       input bit [31:0] wdata, input bit [3:0] strb,
                                       input bit stat_err, output bit [31:0] rdata, output bit err);
    bit [15:0] a = {addr[15:2], 2'b00};
    bit        mapped = 1'b1;
    bit        read_only = 1'b0;
    bit        is_table = 1'b0;
    bit        illegal = 1'b0;
    bit        conflict = 1'b0;
    bit [31:0] mask = '0;
    int        idx;

    rdata = '0;
    err   = 1'b0;

    if (addr[1:0] != 2'b00) begin
      err          = 1'b1;
      m_error[3]   = 1'b1;
      m_error_addr = 32'(addr);
      return;
    end

    if (is_forwarded(addr)) begin
      err   = stat_err;
      rdata = {~addr, addr};
      if (err) begin
        m_error[3]   = 1'b1;
        m_error_addr = 32'(addr);
      end
      return;
    end

    // Read value and access type
    if (a >= 16'h0080 && a < 16'h0100) begin
      idx      = (32'(a) - 'h0080) / 4;
      mapped   = idx < NP;
      is_table = 1'b1;
      if (mapped) begin
        rdata   = m_port_ctrl[idx];
        illegal = wdata[14:8] > 112;
      end
    end else if (a >= 16'h0100 && a < 16'h0200) begin
      idx      = (32'(a) - 'h0100) / 4;
      mapped   = idx / 2 < NP;
      is_table = 1'b1;
      if (mapped) rdata = m_timeout[idx/2][idx%2];
    end else if (a >= 16'h0200 && a < 16'h0400) begin
      idx      = (32'(a) - 'h0200) / 4;
      mapped   = idx < NC;
      is_table = 1'b1;
      if (mapped) rdata = m_bcast[idx];
    end else if (a >= 16'h0400 && a < 16'h0800) begin
      idx      = (32'(a) - 'h0400) / 4;
      mapped   = idx < NP * NV;
      is_table = 1'b1;
      if (mapped) begin
        rdata = m_vn_map[idx/NV][idx%NV];
        if (wdata[8]) begin
          for (int v = 0; v < NV; v++) begin
            if (v != idx % NV && m_vn_map[idx/NV][v][8] &&
                m_vn_map[idx/NV][v][5:0] == wdata[5:0]) begin
              conflict = 1'b1;
            end
          end
        end
      end
    end else if (a >= 16'h0800 && a < 16'h0C00) begin
      idx      = (32'(a) - 'h0800) / 4;
      is_table = 1'b1;
      mapped   = !(write && idx < 32);
      rdata    = m_route[idx];
      illegal  = route_illegal(wdata);
    end else if (a >= 16'h1000 && a < 16'h2000) begin
      idx       = (32'(a) - 'h1000) / 4;
      mapped    = idx < NP * NN;
      read_only = 1'b1;
      if (mapped) rdata = inv_word(idx / NN, idx % NN);
    end else begin
      case (a)
        16'h0000: begin
          read_only = 1'b1;
          rdata     = 32'h4752_0100;
        end
        16'h0004:                                         ;
        16'h0008: begin
          read_only = 1'b1;
          rdata     = m_commit_cnt;
        end
        16'h000C: begin
          read_only = 1'b1;
          rdata     = (any_dirty() ? 32'h0001_0000 : 32'h0) | 32'(port0_up);
        end
        16'h0010:                                         rdata = m_error;
        16'h0014: begin
          read_only = 1'b1;
          rdata     = m_error_addr;
        end
        16'h0020: begin
          rdata = m_mcast_wait;
          mask  = 32'hFFFF;
        end
        16'h0024: begin
          rdata = m_time_chan;
          mask  = 32'h011F;
        end
        16'h0028: begin
          read_only = 1'b1;
          rdata     = bcst_cfg_time[31:0];
        end
        16'h002C: begin
          read_only = 1'b1;
          rdata     = bcst_cfg_time[63:32];
        end
        16'h0050: begin
          read_only = 1'b1;
          rdata     = bcst_cfg_rx_msg[31:0];
        end
        16'h0054: begin
          read_only = 1'b1;
          rdata     = bcst_cfg_rx_msg[63:32];
        end
        16'h0058: begin
          read_only = 1'b1;
          rdata     = 32'(bcst_cfg_rx_msg[79:64]);
        end
        16'h0030: begin
          read_only = 1'b1;
          rdata     = m_scrub_info;
        end
        16'h0034:                                         rdata = 32'(bcst_cfg_babble);
        16'h0038: begin
          rdata = m_bc_quiet;
          mask  = 32'hFFFF;
        end
        16'h0040, 16'h0044: begin
          rdata = m_bc_tx[(a-16'h0040)/4];
          mask  = 32'hFFFF_FFFF;
        end
        16'h0048: begin
          rdata = m_bc_tx[2];
          mask  = 32'hFFFF;
        end
        default:                                          mapped = 1'b0;
      endcase
    end

    // Rejections
    if (!mapped || (write && read_only)) begin
      err        = 1'b1;
      m_error[3] = 1'b1;
    end else if (write && is_table && strb != 4'hF) begin
      err        = 1'b1;
      m_error[2] = 1'b1;
    end else if (write && conflict) begin
      err        = 1'b1;
      m_error[0] = 1'b1;
    end else if (write && illegal) begin
      err        = 1'b1;
      m_error[1] = 1'b1;
    end
    if (err) begin
      m_error_addr = 32'(addr);
      rdata        = '0;
      return;
    end
    if (!write) return;

    // Accepted writes
    if (a >= 16'h0080 && a < 16'h0100) begin
      m_port_ctrl[idx] = wdata & MASK_PORT_CTRL;
      d_port_ctrl[idx] = 1'b1;
    end else if (a >= 16'h0100 && a < 16'h0200) begin
      m_timeout[idx/2][idx%2] = wdata & MASK_TIMEOUT;
      d_timeout[idx/2][idx%2] = 1'b1;
    end else if (a >= 16'h0200 && a < 16'h0400) begin
      m_bcast[idx] = wdata & MASK_BCAST;
      d_bcast[idx] = 1'b1;
    end else if (a >= 16'h0400 && a < 16'h0800) begin
      bit [31:0] old = m_vn_map[idx/NV][idx%NV];
      if (old[8]) d_inv[idx/NV][old[5:0]] = 1'b1;
      if (wdata[8]) d_inv[idx/NV][wdata[5:0]] = 1'b1;
      m_vn_map[idx/NV][idx%NV] = wdata & MASK_VN_MAP;
      d_vn_map[idx/NV][idx%NV] = 1'b1;
    end else if (a >= 16'h0800 && a < 16'h0C00) begin
      m_route[idx] = wdata & MASK_ROUTE;
      d_route[idx] = 1'b1;
    end else begin
      bit [31:0] merged = ((rdata & ~lanes(strb)) | (wdata & lanes(strb))) & mask;
      case (a)
        16'h0004: if (strb[0] && wdata[0]) model_commit();
        16'h0010: if (strb[0]) m_error &= ~(wdata & 32'h7F);
        16'h0020: m_mcast_wait = merged;
        16'h0024: m_time_chan = merged;
        16'h0038: m_bc_quiet = merged;
        16'h0040, 16'h0044, 16'h0048: m_bc_tx[(a-16'h0040)/4] = merged;
        default: ;
      endcase
    end
  endfunction

  // ==========================================================================
  // Live table check
  // ==========================================================================
  int unsigned live_checks = 0;

  // The simulator copies a task or function into every call site, so the large
  // bodies run in one process each and the call sites only hand them work
  string       live_where;
  int unsigned live_asked = 0;
  int unsigned live_done = 0;

  task automatic check_live(string where);
    int unsigned ticket;
    live_where = where;
    ticket     = ++live_asked;
    while (live_done < ticket) @(negedge clk);
  endtask

  initial begin : live_checker
    forever begin
      @(negedge clk);
      if (live_done < live_asked) begin
        check_live_now(live_where);
        live_done = live_asked;
      end
    end
  end

  function automatic void check_live_now(string where);
    for (int p = 0; p < NP; p++) begin
      port_ctrl_t     exp_ctrl;
      timeout_entry_t exp_timeout;
      exp_ctrl.enable        = l_port_ctrl[p][0];
      exp_ctrl.share_limit   = l_port_ctrl[p][14:8];
      exp_timeout.src_stall  = l_timeout[p][0][19:0];
      exp_timeout.sink_stall = l_timeout[p][1][19:0];
      if (cfg_port_ctrl[p] !== exp_ctrl) begin
        $fatal(1, "%s: live PORT_CTRL[%0d] %h, expected %h", where, p, cfg_port_ctrl[p], exp_ctrl);
      end
      if (cfg_timeout[p] !== exp_timeout) begin
        $fatal(1, "%s: live TIMEOUT[%0d] %h, expected %h", where, p, cfg_timeout[p], exp_timeout);
      end
      for (int v = 0; v < NV; v++) begin
        vn_entry_t exp_vn;
        exp_vn.valid  = l_vn_map[p][v][8];
        exp_vn.vn     = l_vn_map[p][v][5:0];
        exp_vn.parity = ^{exp_vn.valid, exp_vn.vn};
        if (cfg_vn_table[p][v] !== exp_vn) begin
          $fatal(1, "%s: live VN_MAP[%0d][%0d] %h, expected %h", where, p, v, cfg_vn_table[p][v],
                 exp_vn);
        end
      end
      for (int n = 0; n < NN; n++) begin
        bit            [31:0] word = l_inv[p][n];
        vn_inv_entry_t        exp_inv;
        exp_inv.valid  = word[8];
        exp_inv.vc     = word[2:0];
        exp_inv.parity = ^{exp_inv.valid, exp_inv.vc};
        if (cfg_vn_inv[p][n] !== exp_inv) begin
          $fatal(1, "%s: live VN_INV[%0d][%0d] %h, expected %h", where, p, n, cfg_vn_inv[p][n],
                 exp_inv);
        end
      end
    end
    for (int c = 0; c < NC; c++) begin
      bcast_entry_t exp_bcast;
      exp_bcast.enable    = l_bcast[c][0];
      exp_bcast.rate      = l_bcast[c][15:8];
      exp_bcast.port_mask = l_bcast[c][25:16];
      if (cfg_bcast[c] !== exp_bcast) begin
        $fatal(1, "%s: live BCAST[%0d] %h, expected %h", where, c, cfg_bcast[c], exp_bcast);
      end
    end
    for (int a = 0; a < 256; a++) begin
      route_entry_t exp_route;
      exp_route.ports    = l_route[a][9:0];
      exp_route.mode     = route_mode_e'(l_route[a][13:12]);
      exp_route.del_mask = l_route[a][25:16];
      exp_route.parity   = ^{exp_route.ports, exp_route.mode, exp_route.del_mask};
      if (cfg_route[a] !== exp_route) begin
        $fatal(1, "%s: live ROUTE[%0d] %h, expected %h", where, a, cfg_route[a], exp_route);
      end
    end
    if (cfg_hdr_commit_cnt !== m_commit_cnt[15:0]) begin
      $fatal(1, "%s: commit count to lookup %0d, expected %0d", where, cfg_hdr_commit_cnt,
             m_commit_cnt);
    end
    if (cfg_conn_commit_cnt !== m_commit_cnt[15:0]) begin
      $fatal(1, "%s: commit count to allocator %0d, expected %0d", where, cfg_conn_commit_cnt,
             m_commit_cnt);
    end
    if (cfg_mcast_wait !== m_mcast_wait[15:0]) begin
      $fatal(1, "%s: MCAST_WAIT output %h, expected %h", where, cfg_mcast_wait, m_mcast_wait);
    end
    if (cfg_time_chan !== m_time_chan[4:0] || cfg_bcst_time_enable !== m_time_chan[8]) begin
      $fatal(1, "%s: TIME_CHAN output %b %h, expected %h", where, cfg_bcst_time_enable,
             cfg_time_chan, m_time_chan);
    end
    if (cfg_bcst_quiet !== m_bc_quiet[15:0]) begin
      $fatal(1, "%s: BC_QUIET output %h, expected %h", where, cfg_bcst_quiet, m_bc_quiet);
    end
    if (cfg_bcst_send_msg !== {m_bc_tx[2][15:0], m_bc_tx[1], m_bc_tx[0]}) begin
      $fatal(1, "%s: BC_TX message %h, expected %h %h %h", where, cfg_bcst_send_msg, m_bc_tx[2],
             m_bc_tx[1], m_bc_tx[0]);
    end
    live_checks++;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // APB master
  // ==========================================================================
  int unsigned        accesses = 0;
  bit                 expect_stat = 1'b0;
  bit                 last_err;
  bit          [31:0] last_rdata;

  // Send and flag-clear pulses of the broadcast registers. The send pulse is
  // expected only in the last cycle of a write to BC_TX2 that completes
  // without error, and the clear pulse only in the last cycle of such a write
  // to BABBLE, so that it meets a detection of that cycle. In-band commands
  // use the register port only outside APB access phases, so pulses there
  // are not checked here.
  bit          [15:0] cur_addr;
  bit                 cur_write;
  bit          [31:0] cur_wdata;
  bit          [ 3:0] cur_strb;
  int unsigned        sends_seen = 0;
  int unsigned        clears_seen = 0;

  always @(negedge clk) begin
    bit                 done;
    bit                 exp_send;
    bit [NUM_PORTS-1:0] exp_clear;

    done      = rst_n && psel && penable && pready && cur_write && !pslverr;
    exp_send  = done && {cur_addr[15:2], 2'b00} == 16'h0048;
    exp_clear = (done && {cur_addr[15:2], 2'b00} == 16'h0034) ?
                cur_wdata[NUM_PORTS-1:0] & lanes(cur_strb) : '0;
    if (psel && penable && cfg_bcst_send !== exp_send) begin
      $fatal(1, "BC_TX send pulse %b, expected %b (address %h)", cfg_bcst_send, exp_send,
             cur_addr);
    end
    if (rst_n && psel && penable && cfg_bcst_babble_clear !== exp_clear) begin
      $fatal(1, "BABBLE clear %b, expected %b (address %h)", cfg_bcst_babble_clear, exp_clear,
             cur_addr);
    end
    if (exp_send) sends_seen++;
    if (exp_clear != '0) clears_seen++;
  end

  // With the engine idle, only the access phase of a forwarded APB access
  // may reach the counter unit
  always @(negedge clk) begin
    if (cfg_stat_req && inband_quiet) begin
      if (!expect_stat || !psel || !penable) $fatal(1, "cfg_stat_req outside a forwarded access");
      if (cfg_stat_addr !== paddr || cfg_stat_write !== pwrite ||
          (pwrite && cfg_stat_wdata !== pwdata)) begin
        $fatal(1, "forwarded access carries the wrong address, direction or data");
      end
    end
  end

  typedef struct {
    bit        write;
    bit [15:0] addr;
    bit [31:0] wdata;
    bit [3:0]  strb;
  } apb_req_t;

  apb_req_t    apb_queue[$];
  int unsigned apb_asked = 0;
  int unsigned apb_served = 0;

  task automatic apb(input bit write, input bit [15:0] addr, input bit [31:0] wdata,
                     input bit [3:0] strb);
    apb_req_t    req;
    int unsigned ticket;
    req.write = write;
    req.addr  = addr;
    req.wdata = wdata;
    req.strb  = strb;
    apb_queue.push_back(req);
    ticket = ++apb_asked;
    while (apb_served < ticket) @(posedge clk);
  endtask

  initial begin : apb_master
    forever begin
      apb_req_t req;
      while (apb_queue.size() == 0) @(posedge clk);
      req = apb_queue.pop_front();
      apb_access(req.write, req.addr, req.wdata, req.strb);
      apb_served++;
    end
  end

  // The model is updated when the access completes, after any in-band
  // access that the APB access waited for
  task automatic apb_access(input bit write, input bit [15:0] addr, input bit [31:0] wdata,
                            input bit [3:0] strb);
    bit          [31:0] exp_rdata;
    bit                 exp_err;
    bit                 fwd = is_forwarded(addr);
    bit                 quiet_throughout;
    int unsigned        waited = 0;

    // Broadcast unit stand-in, stable for the access
    babble_random   = NUM_PORTS'($urandom());
    bcst_cfg_time   = {$urandom(), $urandom()};
    bcst_cfg_rx_msg = {16'($urandom()), $urandom(), $urandom()};
    cur_addr        = addr;
    cur_write       = write;
    cur_wdata       = wdata;
    cur_strb        = strb;

    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= wdata;
    pstrb   <= strb;
    pprot   <= 3'($urandom);

    @(posedge clk);
    penable <= 1'b1;
    expect_stat = fwd;
    quiet_throughout = inband_quiet;
    forever begin
      @(posedge clk);
      quiet_throughout &= inband_quiet;
      if (pready) break;
      waited++;
      if (waited > 64) $fatal(1, "access to %h never completes", addr);
    end
    last_err   = pslverr;
    last_rdata = prdata;
    psel    <= 1'b0;
    penable <= 1'b0;
    expect_stat = 1'b0;

    model_access(write, addr, wdata, strb, stat_error_of(addr, write), exp_rdata, exp_err);

    if (!fwd && waited != 0) $fatal(1, "access to %h took %0d wait states", addr, waited);
    // The request reaches the counter unit a cycle into the access phase
    if (fwd && quiet_throughout && waited != stat_delay + 3) begin
      $fatal(1, "access to %h took %0d wait states, expected %0d", addr, waited, stat_delay + 3);
    end
    if (!apb_check) return;
    if (last_err !== exp_err) begin
      $fatal(1, "%s %h (data %h strobe %h): PSLVERR %b, expected %b", write ? "write" : "read",
             addr, wdata, strb, last_err, exp_err);
    end
    if (!write && !exp_err && last_rdata !== exp_rdata) begin
      $fatal(1, "read %h: %h, expected %h", addr, last_rdata, exp_rdata);
    end
    accesses++;
  endtask

  task automatic apb_write(input bit [15:0] addr, input bit [31:0] wdata, input bit expect_err);
    apb(1'b1, addr, wdata, 4'hF);
    if (last_err != expect_err)
      $fatal(1, "write %h: PSLVERR %b, expected %b", addr, last_err, expect_err);
  endtask

  task automatic apb_read_expect(input bit [15:0] addr, input bit [31:0] value);
    apb(1'b0, addr, '0, 4'h0);
    if (last_err || last_rdata !== value) begin
      $fatal(1, "read %h: %h (PSLVERR %b), expected %h", addr, last_rdata, last_err, value);
    end
  endtask

  task automatic commit();
    apb(1'b1, 16'h0004, 32'h1, 4'hF);
    check_live("commit");
  endtask

  // ==========================================================================
  // Port 0 as the router sees it
  // ==========================================================================
  typedef byte unsigned bytes_t[$];

  typedef struct {
    word_t word;
    bit    first;
  } queued_word_t;

  int unsigned                tx_gap_pct = 0;
  int unsigned                rx_credit_pct = 100;
  int unsigned                rx_limit = 16;
  int unsigned                tx_credit            [NUM_VCS];
  logic         [NUM_VCS-1:0] tx_pending;
  int unsigned                rx_owed              [NUM_VCS];
  queued_word_t               tx_queue             [NUM_VCS] [$];
  bytes_t                     reply_part           [NUM_VCS];
  bit                         reply_open           [NUM_VCS];
  bytes_t                     expect_reply         [NUM_VCS] [$];
  int                         reply_order          [      $];
  int unsigned                replies_checked = 0;
  int unsigned                refused_events = 0;
  int unsigned                refused_expected = 0;
  int unsigned                error_events = 0;
  int unsigned                quiet_count = 0;
  bit                         inband_quiet;
  bit                         capture_raw          [NUM_VCS];
  bytes_t                     raw_reply            [NUM_VCS] [$];
  bit                         apb_check = 1'b1;
  int unsigned                cycle = 0;

  always @(posedge clk) cycle++;

  assign apb_fwd_phase = psel && penable;
  assign port_up       = NUM_PORTS'(port0_up);

  always_comb begin
    inband_quiet = quiet_count > 300;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (tx_queue[v].size() != 0 || expect_reply[v].size() != 0) inband_quiet = 1'b0;
    end
  end

  // Transmit side: a credit pulsed in one cycle is used from the next
  always @(negedge clk) begin
    txp_cfg_word = '0;
    if (!rst_n || !port0_up) begin
      for (int v = 0; v < NUM_VCS; v++) tx_credit[v] = 0;
      tx_pending = '0;
    end else begin
      for (int v = 0; v < NUM_VCS; v++) tx_credit[v] += int'(tx_pending[v]);
      tx_pending = cfg_txp_credit;
      if ($urandom_range(0, 99) >= tx_gap_pct) begin
        int unsigned  start;
        int unsigned  v;
        queued_word_t item;
        start = $urandom_range(0, NUM_VCS - 1);
        for (int i = 0; i < NUM_VCS; i++) begin
          v = (start + i) % NUM_VCS;
          if (tx_queue[v].size() != 0 && tx_credit[v] != 0) begin
            item = tx_queue[v].pop_front();
            txp_cfg_word.valid = 1'b1;
            txp_cfg_word.vc    = VC_W'(v);
            txp_cfg_word.word  = item.word;
            tx_credit[v]--;
            quiet_count = 0;
            break;
          end
        end
      end
    end
    if (!txp_cfg_word.valid && quiet_count < 1000) quiet_count++;
  end

  // Receive side: replies checked against the model, credits at random
  always @(negedge clk) begin
    rxp_cfg_credit = '0;
    if (!rst_n || !port0_up) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        rx_owed[v] = 0;
        reply_part[v].delete();
        reply_open[v] = 1'b0;
      end
    end else begin
      if (cfg_rxp_word.valid) begin
        int unsigned  v;
        bit           ended;
        byte unsigned value;
        v     = cfg_rxp_word.vc;
        ended = 1'b0;
        if (rx_owed[v] == 0) $fatal(1, "reply word on VC %0d without credit", v);
        rx_owed[v]--;
        reply_open[v] = 1'b1;
        for (int k = 0; k < 8; k++) begin
          value = cfg_rxp_word.word.data[8*k+:8];
          if (ended) begin
            if (!cfg_rxp_word.word.flag[k] || value != 8'(CTRL_FILL)) begin
              $fatal(1, "reply word on VC %0d not filled after its end marker", v);
            end
          end else if (cfg_rxp_word.word.flag[k]) begin
            if (value != 8'(CTRL_EOP)) $fatal(1, "reply on VC %0d ends with %h", v, value);
            ended = 1'b1;
          end else begin
            reply_part[v].push_back(value);
          end
        end
        if (ended && capture_raw[v]) begin
          raw_reply[v].push_back(reply_part[v]);
          reply_part[v].delete();
          reply_open[v] = 1'b0;
        end else if (ended) begin
          check_reply(v, reply_part[v]);
          reply_part[v].delete();
          reply_open[v] = 1'b0;
        end
        quiet_count = 0;
      end
      for (int v = 0; v < NUM_VCS; v++) begin
        if (rx_owed[v] < rx_limit && $urandom_range(0, 99) < rx_credit_pct) begin
          rxp_cfg_credit[v] = 1'b1;
          rx_owed[v]++;
        end
      end
    end
  end

  // The engine's link rises in the first cycle after reset
  bit link_seen = 1'b0;

  always @(negedge clk) begin
    if (rst_n && cfg_stat_inband_event) refused_events++;
    if (rst_n && cfg_stat_error_event) error_events++;
    if (rst_n && link_seen && cfg_rxp_link_up !== 1'b1) $fatal(1, "engine link down out of reset");
    if (!rst_n && cfg_rxp_link_up !== 1'b0) $fatal(1, "engine link up in reset");
    link_seen = rst_n;
  end

  function automatic void check_reply(int unsigned vc, bytes_t got);
    bytes_t want;
    if (expect_reply[vc].size() == 0) $fatal(1, "unexpected reply on VC %0d", vc);
    want = expect_reply[vc].pop_front();
    if (got.size() != want.size()) begin
      $fatal(1, "reply on VC %0d has %0d bytes, expected %0d", vc, got.size(), want.size());
    end
    foreach (want[i]) begin
      if (got[i] != want[i]) begin
        $display("got  %p", got);
        $display("want %p", want);
        $fatal(1, "reply on VC %0d byte %0d is %h, expected %h", vc, i, got[i], want[i]);
      end
    end
    reply_order.push_back(vc);
    replies_checked++;
  endfunction

  // ==========================================================================
  // In-band model
  // ==========================================================================
  typedef struct {
    bit [7:0]  opcode;
    bit [7:0]  zero;
    bit [15:0] addr;
    bit [31:0] data;
  } command_t;

  typedef command_t commands_t[$];

  function automatic bytes_t make_packet(bytes_t path, commands_t commands);
    bytes_t bytes;
    bytes.push_back(8'(path.size()));
    foreach (path[i]) bytes.push_back(path[i]);
    foreach (commands[i]) begin
      bytes.push_back(commands[i].opcode);
      bytes.push_back(commands[i].zero);
      bytes.push_back(commands[i].addr[7:0]);
      bytes.push_back(commands[i].addr[15:8]);
      for (int k = 0; k < 4; k++) bytes.push_back(commands[i].data[8*k+:8]);
    end
    return bytes;
  endfunction

  // Outcome of a command packet: refused, or executed with a reply
  function automatic void model_inband(bytes_t bytes, bit eep, output bit refused,
                                       output bit has_reply, output bytes_t reply);
    int unsigned size = bytes.size();
    int unsigned words = (size + 8) / 8;
    int unsigned path_len = size > 0 ? bytes[0] : 0;
    int unsigned count;

    reply.delete();
    refused   = eep || words > 64 || size == 0 || path_len > 16 || size < path_len + 1 ||
                (size - path_len - 1) % 8 != 0;
    has_reply = !refused && size > 1;
    if (refused) begin
      m_error[6] = 1'b1;
      return;
    end
    for (int i = 1; i <= path_len; i++) reply.push_back(bytes[i]);
    count = (size - path_len - 1) / 8;
    for (int c = 0; c < count; c++) begin
      int unsigned        base = path_len + 1 + 8 * c;
      bit          [ 7:0] opcode = bytes[base];
      bit          [15:0] addr = {bytes[base+3], bytes[base+2]};
      bit          [31:0] wdata = {bytes[base+7], bytes[base+6], bytes[base+5], bytes[base+4]};
      bit          [31:0] rdata = '0;
      bit                 err = 1'b1;
      if ((opcode == 1 || opcode == 2) && bytes[base+1] == 0) begin
        bit write = opcode == 2;
        model_access(write, addr, wdata, 4'hF, stat_error_of(addr, write), rdata, err);
        if (write || err) rdata = '0;
      end
      reply.push_back(opcode);
      reply.push_back(8'(err));
      reply.push_back(addr[7:0]);
      reply.push_back(addr[15:8]);
      for (int k = 0; k < 4; k++) reply.push_back(rdata[8*k+:8]);
    end
  endfunction

  // Queue a packet on a VC of port 0, as words with its end marker
  function automatic void queue_packet(int unsigned vc, bytes_t bytes, bit eep);
    int unsigned size = bytes.size();
    for (int w = 0; w <= size / 8; w++) begin
      queued_word_t item;
      item.first = w == 0;
      for (int k = 0; k < 8; k++) begin
        int unsigned j = 8 * w + k;
        if (j < size) begin
          item.word.flag[k]      = 1'b0;
          item.word.data[8*k+:8] = bytes[j];
        end else begin
          item.word.flag[k]      = 1'b1;
          item.word.data[8*k+:8] = j == size ? (eep ? 8'(CTRL_EEP) : 8'(CTRL_EOP)) : 8'(CTRL_FILL);
        end
      end
      tx_queue[vc].push_back(item);
    end
  endfunction

  typedef struct {
    int unsigned vc;
    bytes_t      bytes;
    bit          eep;
  } send_req_t;

  send_req_t send_queue[$];
  int unsigned send_asked = 0;
  int unsigned send_done = 0;

  task automatic send_inband(int unsigned vc, bytes_t bytes, bit eep = 1'b0);
    send_req_t   req;
    int unsigned ticket;
    req.vc    = vc;
    req.bytes = bytes;
    req.eep   = eep;
    send_queue.push_back(req);
    ticket = ++send_asked;
    while (send_done < ticket) @(negedge clk);
  endtask

  initial begin : inband_sender
    forever begin
      @(negedge clk);
      while (send_queue.size() != 0) begin
        send_req_t req;
        bit        refused;
        bit        has_reply;
        bytes_t    reply;
        req = send_queue.pop_front();
        model_inband(req.bytes, req.eep, refused, has_reply, reply);
        if (refused) refused_expected++;
        if (has_reply) expect_reply[req.vc].push_back(reply);
        queue_packet(req.vc, req.bytes, req.eep);
        send_done++;
      end
    end
  end

  // The engine's state is read only to know when it has gone quiet
  task automatic wait_inband(int unsigned limit = 40000);
    int unsigned idle = 0;
    for (int unsigned c = 0; c < limit; c++) begin
      @(negedge clk);
      if (inband_quiet && refused_events == refused_expected &&
          32'(u_cfg.u_inband.state_q) == 0) begin
        idle++;
      end else begin
        idle = 0;
      end
      if (idle > 20) return;
    end
    $fatal(1, "in-band engine not done after %0d cycles: %0d refusals of %0d", limit,
           refused_events, refused_expected);
  endtask

  function automatic command_t cmd(bit [7:0] opcode, bit [15:0] addr, bit [31:0] data = 0);
    command_t command;
    command.opcode = opcode;
    command.zero   = 0;
    command.addr   = addr;
    command.data   = data;
    return command;
  endfunction

  function automatic bytes_t random_path(int unsigned length);
    bytes_t path;
    for (int i = 0; i < length; i++) path.push_back(8'($urandom));
    return path;
  endfunction

  // A command of any kind, legal or not, on any part of the map
  function automatic command_t random_command();
    command_t command;
    int unsigned kind = $urandom_range(0, 99);
    command =
        cmd($urandom_range(0, 5) == 0 ? 8'($urandom) : 8'($urandom_range(1, 2)), '0, $urandom);
    if ($urandom_range(0, 19) == 0) command.zero = 8'($urandom);
    if (kind < 20) begin
      command.addr = route_addr($urandom_range(0, 255));
      command.data = random_route_word();
    end else if (kind < 35) begin
      command.addr = vn_map_addr($urandom_range(0, 9), $urandom_range(0, 7));
      command.data = ($urandom & 32'hFFFF_FEC0) | ($urandom_range(0, 3) != 0 ? 32'h100 : 32'h0) |
          32'($urandom_range(0, 11));
    end else if (kind < 45) begin
      command.addr = vn_inv_addr($urandom_range(0, 9), $urandom_range(0, 63));
    end else if (kind < 55) begin
      command.addr = 16'(16'h0080 + 4 * $urandom_range(0, 11));
      command.data = ($urandom & ~32'h7F00) | (32'($urandom_range(100, 127)) << 8);
    end else if (kind < 62) begin
      command.addr = 16'(16'h0100 + 4 * $urandom_range(0, 21));
    end else if (kind < 68) begin
      command.addr = 16'(16'h0200 + 4 * $urandom_range(0, 33));
    end else if (kind < 80) begin
      command.addr = 16'(4 * $urandom_range(0, 31));
      if (command.addr == 16'h0004) command.data[0] = $urandom_range(0, 3) == 0;
    end else if (kind < 90) begin
      command.addr = 16'(16'h2000 + 4 * $urandom_range(0, 1023));
    end else if (kind < 95) begin
      command.addr = 16'($urandom);
    end else begin
      command.addr = 16'h0018 + 16'(4 * $urandom_range(0, 1));
    end
    return command;
  endfunction

  // ==========================================================================
  // Directed tests
  // ==========================================================================
  localparam bit [15:0] A_ERROR = 16'h0010;
  localparam bit [15:0] A_ERROR_ADDR = 16'h0014;

  function automatic bit [15:0] vn_map_addr(int p, int v);
    return 16'(16'h0400 + 4 * (p * 8 + v));
  endfunction

  function automatic bit [15:0] vn_inv_addr(int p, int n);
    return 16'(16'h1000 + 4 * (p * 64 + n));
  endfunction

  function automatic bit [15:0] route_addr(int a);
    return 16'(16'h0800 + 4 * a);
  endfunction

  task automatic sweep_reads(bit [15:0] first, bit [15:0] last);
    for (int a = 32'(first); a <= 32'(last); a += 4) apb(1'b0, 16'(a), '0, 4'h0);
  endtask

  task automatic test_control_access();
    bit [15:0] ctrl_addrs[$];
    for (int a = 0; a < 16'h80; a += 4) ctrl_addrs.push_back(16'(a));
    for (int round = 0; round < 4; round++) begin
      foreach (ctrl_addrs[i]) begin
        if (ctrl_addrs[i] == 16'h0004) continue;
        apb(1'b1, ctrl_addrs[i], $urandom, 4'($urandom));
        apb(1'b0, ctrl_addrs[i], '0, 4'h0);
      end
    end
    foreach (ctrl_addrs[i]) apb(1'b1, ctrl_addrs[i], 32'hFFFF_FFFE, 4'hF);
    sweep_reads(16'h0000, 16'h007C);

    // Read-only register write
    apb_write(16'h0000, 32'h0, 1'b1);
    apb_read_expect(A_ERROR_ADDR, 32'h0000);
    apb_write(16'h0008, 32'h0, 1'b1);
    apb_read_expect(A_ERROR_ADDR, 32'h0008);
    apb_read_expect(16'h0004, 32'h0);
    apb_write(A_ERROR, 32'hFFFF_FFFF, 1'b0);
    apb_read_expect(A_ERROR, 32'h0);
  endtask

  task automatic test_vn_map();
    // VC 5 of port 3 holds VN 5, so VC 2 may not take it
    apb_write(vn_map_addr(3, 2), 32'h105, 1'b1);
    apb_read_expect(A_ERROR, 32'h1);
    apb_read_expect(A_ERROR_ADDR, 32'(vn_map_addr(3, 2)));
    apb_read_expect(vn_map_addr(3, 2), 32'h102);
    apb_read_expect(vn_inv_addr(3, 5), 32'h105);
    apb_read_expect(vn_inv_addr(3, 2), 32'h102);
    apb_write(A_ERROR, 32'h1, 1'b0);

    // Move VC 5 away, then VC 2 takes VN 5
    apb_write(vn_map_addr(3, 5), 32'h128, 1'b0);
    apb_read_expect(vn_inv_addr(3, 5), 32'h0);
    apb_read_expect(vn_inv_addr(3, 40), 32'h105);
    apb_write(vn_map_addr(3, 2), 32'h105, 1'b0);
    apb_read_expect(vn_inv_addr(3, 2), 32'h0);
    apb_read_expect(vn_inv_addr(3, 5), 32'h102);

    // Rewrite with the current value, then unmap
    apb_write(vn_map_addr(3, 2), 32'h105, 1'b0);
    apb_read_expect(vn_inv_addr(3, 5), 32'h102);
    apb_write(vn_map_addr(3, 2), 32'h005, 1'b0);
    apb_read_expect(vn_inv_addr(3, 5), 32'h0);
    apb_read_expect(vn_map_addr(3, 2), 32'h005);

    // An unmapped VC's VN does not block others
    apb_write(vn_map_addr(3, 6), 32'h105, 1'b0);
    apb_read_expect(vn_inv_addr(3, 5), 32'h106);
    apb_write(vn_map_addr(3, 6), 32'h106, 1'b0);

    // Same VN on another port is legal
    apb_write(vn_map_addr(4, 0), 32'h128, 1'b0);
    apb_read_expect(A_ERROR, 32'h0);

    // Beyond 80 entries and the inverse window are unmapped or read-only
    apb_write(vn_map_addr(10, 0), 32'h100, 1'b1);
    apb_read_expect(A_ERROR, 32'h8);
    apb(1'b0, vn_inv_addr(10, 0), '0, 4'h0);
    if (!last_err) $fatal(1, "VN_INV beyond 640 entries must be unmapped");
    apb_write(vn_inv_addr(0, 0), 32'h100, 1'b1);
    apb_write(A_ERROR, 32'h7F, 1'b0);

    sweep_reads(16'h1000, 16'h19FC);
    commit();
  endtask

  task automatic test_route_port_ctrl();
    apb_write(route_addr(40), 32'h0000_3004, 1'b1);  // mode 3
    apb_read_expect(A_ERROR, 32'h2);
    apb_write(route_addr(40), 32'h0000_0006, 1'b1);  // single, two ports
    apb_write(route_addr(40), 32'h0008_0004, 1'b1);  // deletion outside the port set
    apb_read_expect(route_addr(40), 32'h0);
    apb_write(route_addr(40), 32'h0000_0000, 1'b0);  // empty set, single
    apb_write(route_addr(41), 32'h0000_2000, 1'b0);  // empty set, group adaptive
    apb_write(route_addr(42), 32'h0004_0004, 1'b0);  // single with deletion
    apb_write(route_addr(43), 32'h0206_1206, 1'b0);  // multicast
    apb_write(route_addr(44), 32'h0000_2300, 1'b0);  // group adaptive
    apb_write(route_addr(255), 32'hFC00_1001, 1'b0);  // unlisted bits ignored
    apb_read_expect(route_addr(255), 32'h0000_1001);
    apb_write(route_addr(10), 32'h0000_0004, 1'b1);  // path address
    apb_read_expect(A_ERROR, 32'hA);
    apb_read_expect(route_addr(10), 32'h0);
    apb_write(A_ERROR, 32'hA, 1'b0);

    apb_write(16'h0080 + 4 * 2, 32'h0000_7100, 1'b1);  // share 113
    apb_read_expect(A_ERROR, 32'h2);
    apb_write(16'h0080 + 4 * 2, 32'h0000_7000, 1'b0);  // share 112, disabled
    apb_write(16'h0080 + 4 * 9, 32'h0000_0001, 1'b0);
    apb_write(16'h0080 + 4 * 10, 32'h0000_0001, 1'b1);
    apb_write(A_ERROR, 32'hA, 1'b0);

    check_live("before commit");
    commit();
    apb_read_expect(16'h000C, 32'h0);
  endtask

  task automatic test_strobe();
    bit [15:0] table_addrs[5] = '{16'h0084, 16'h0104, 16'h0204, 16'h0404, 16'h0880};
    foreach (table_addrs[i]) begin
      apb(1'b1, table_addrs[i], 32'h0000_0001, 4'h7);
      if (!last_err) $fatal(1, "partial strobe to %h accepted", table_addrs[i]);
      apb(1'b1, table_addrs[i], 32'h0000_0001, 4'h1);
      apb(1'b1, table_addrs[i], 32'h0000_0001, 4'h0);
      apb_read_expect(A_ERROR, 32'h4);
      apb_write(A_ERROR, 32'h4, 1'b0);
    end

    // Control registers honour byte lanes
    apb_write(16'h0020, 32'h0000_0040, 1'b0);
    apb(1'b1, 16'h0020, 32'hAAAA_1234, 4'h2);
    apb_read_expect(16'h0020, 32'h0000_1240);
    apb_write(16'h0044, 32'h0000_0000, 1'b0);
    apb(1'b1, 16'h0044, 32'h1122_3344, 4'h9);
    apb_read_expect(16'h0044, 32'h1100_0044);
  endtask

  route_entry_t [NUM_LOG_ADDRS-1:FIRST_LOG_ADDR] upset_route;

  task automatic test_commit_only_written();
    bit [31:0] upset_word;

    apb_write(route_addr(100), 32'h0000_1003, 1'b0);
    apb_write(16'h0200 + 4 * 7, 32'h0155_2301, 1'b0);
    apb_write(16'h0100 + 8 * 4 + 4, 32'h0001_2345, 1'b0);
    apb_read_expect(16'h000C, 32'h0001_0000);
    check_live("written, not committed");
    commit();
    apb_read_expect(16'h000C, 32'h0);

    // An upset in an unwritten shadow entry never reaches the live table
    upset_word             = 32'h0000_1007;
    upset_route            = u_cfg.u_tables.shadow_route;
    upset_route[100].ports = upset_word[9:0];
    upset_route[100].mode  = route_mode_e'(upset_word[13:12]);
    @(negedge clk);
    // Force the whole table, since an element of a variable cannot be forced
    force u_cfg.u_tables.shadow_route = upset_route;
    @(negedge clk);
    release u_cfg.u_tables.shadow_route;
    m_route[100] = upset_word;
    apb_read_expect(route_addr(100), upset_word);
    apb_write(route_addr(101), 32'h0000_0008, 1'b0);
    commit();
    if (cfg_route[100].ports !== 10'h003) $fatal(1, "unwritten shadow entry was committed");

    apb_write(route_addr(100), 32'h0000_1005, 1'b0);
    commit();

    // Commit needs bit 0 and its byte lane
    apb(1'b1, 16'h0004, 32'hFFFF_FFFE, 4'hF);
    apb(1'b1, 16'h0004, 32'h0000_0001, 4'hE);
    check_live("no commit");
    for (int i = 0; i < 5; i++) commit();
    apb_read_expect(16'h0008, m_commit_cnt);
  endtask

  task automatic test_forwarded();
    for (int i = 0; i < 40; i++) begin
      bit [15:0] addr = (i % 4 == 0) ? 16'h0018 : (i % 4 == 1) ? 16'h001C :
                        16'(16'h2000 + 4 * $urandom_range(
          0, 1023
      ));
      apb(1'($urandom), addr, $urandom, 4'hF);
    end
    apb(1'b0, 16'h2FFC, '0, 4'h0);
    apb(1'b0, 16'h3000, '0, 4'h0);
    if (!last_err) $fatal(1, "0x3000 must be unmapped");
    apb(1'b0, 16'hFFFC, '0, 4'h0);
  endtask

  task automatic test_integrity();
    @(posedge clk);
    integrity_pulse <= 10'h040;
    @(posedge clk);
    integrity_pulse <= '0;
    m_error[5] = 1'b1;
    apb_read_expect(A_ERROR, m_error);
    apb_write(A_ERROR, 32'h20, 1'b0);
    apb_read_expect(A_ERROR, m_error);
  endtask

  // Reset lands in the access phase of a write, which is held and then
  // completes after one wait state in the first cycle after release, in
  // which the access is decoded again
  task automatic test_reset_in_access();
    apb_write(route_addr(77), 32'h0000_0010, 1'b0);
    commit();
    apb_write(16'h0020, 32'h0000_0099, 1'b0);

    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= 16'h0020;
    pwdata  <= 32'h0000_1234;
    pstrb   <= 4'hF;
    @(posedge clk);
    penable <= 1'b1;
    #1 rst_n = 1'b0;
    model_reset();
    repeat (3) begin
      @(posedge clk);
      if (pready !== 1'b0) $fatal(1, "PREADY high in reset");
      if (cfg_stat_req !== 1'b0) $fatal(1, "cfg_stat_req high in reset");
    end
    check_live("in reset");
    @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
    if (pready !== 1'b0) $fatal(1, "held write completed before its decode after reset");
    @(posedge clk);
    if (pready !== 1'b1 || pslverr !== 1'b0) begin
      $fatal(1, "held write did not complete in the second cycle after reset");
    end
    psel    <= 1'b0;
    penable <= 1'b0;
    m_mcast_wait = 32'h1234;
    apb_read_expect(16'h0020, 32'h1234);
    check_live("after reset");

    // Setup in reset, access phase in the first cycle after release
    @(posedge clk);
    #1 rst_n = 1'b0;
    model_reset();
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= 16'h0020;
    @(posedge clk);
    penable <= 1'b1;
    #1 rst_n = 1'b1;
    @(posedge clk);
    if (pready !== 1'b0) $fatal(1, "read completed before its decode after reset");
    @(posedge clk);
    if (pready !== 1'b1 || pslverr !== 1'b0 || prdata !== 32'd64) begin
      $fatal(1, "read in the second cycle after reset: ready %b error %b data %h", pready,
             pslverr, prdata);
    end
    psel    <= 1'b0;
    penable <= 1'b0;
    sweep_reads(16'h0000, 16'h0BFC);
    check_live("after second reset");
  endtask

  // ==========================================================================
  // In-band tests
  // ==========================================================================
  task automatic test_inband_basic();
    commands_t commands;
    port0_up = 1'b1;
    repeat (20) @(posedge clk);

    // Every path length, so every byte offset of the commands
    for (int n = 0; n <= 16; n++) begin
      commands.delete();
      commands.push_back(cmd(1, 16'h0000));
      commands.push_back(cmd(2, 16'h0020, 32'h100 + n));
      commands.push_back(cmd(1, 16'h0020));
      commands.push_back(cmd(1, vn_inv_addr(n % 10, n)));
      commands.push_back(cmd(2, route_addr(40 + n), 32'h0000_0004 << (n % 8)));
      commands.push_back(cmd(1, route_addr(40 + n)));
      commands.push_back(cmd(1, 16'(16'h2000 + 4 * n)));
      send_inband($urandom_range(0, 7), make_packet(random_path(n), commands));
      wait_inband();
    end
    commit();

    // Opcodes other than read and write, a nonzero second byte, rejections
    commands.delete();
    commands.push_back(cmd(0, 16'h0000));
    commands.push_back(cmd(3, 16'h0020, 32'h55));
    commands.push_back(cmd(1, 16'h0000));
    commands[2].zero = 8'h01;
    commands.push_back(cmd(2, 16'h0000, 32'h1));
    commands.push_back(cmd(2, route_addr(60), 32'h0000_3004));
    commands.push_back(cmd(2, vn_map_addr(2, 1), 32'h105));
    commands.push_back(cmd(1, 16'h0022));
    commands.push_back(cmd(1, 16'h0010));
    commands.push_back(cmd(1, 16'h0014));
    commands.push_back(cmd(2, 16'h2004, 32'h0));
    commands.push_back(cmd(1, 16'h0014));
    commands.push_back(cmd(2, 16'h0010, 32'h7F));
    commands.push_back(cmd(1, 16'h0010));
    send_inband(3, make_packet(random_path(2), commands));
    wait_inband();
    apb_read_expect(A_ERROR, m_error);
    apb_read_expect(A_ERROR_ADDR, m_error_addr);

    // A reply of the path alone, and a packet that has no reply
    send_inband(5, make_packet(random_path(9), commands_t'{}));
    send_inband(6, make_packet(bytes_t'{}, commands_t'{}));
    wait_inband();

    // Write and commit tables in-band
    commands.delete();
    commands.push_back(cmd(2, vn_map_addr(4, 3), 32'h12A));
    commands.push_back(cmd(2, route_addr(200), 32'h0206_1206));
    commands.push_back(cmd(2, 16'h0080 + 4 * 7, 32'h0000_4001));
    commands.push_back(cmd(2, 16'h0104 + 8 * 2, 32'h0001_0000));
    commands.push_back(cmd(2, 16'h0200 + 4 * 9, 32'h01FE_0801));
    commands.push_back(cmd(1, 16'h000C));
    commands.push_back(cmd(2, 16'h0004, 32'h1));
    commands.push_back(cmd(1, 16'h0008));
    commands.push_back(cmd(1, vn_inv_addr(4, 42)));
    send_inband(0, make_packet(random_path(4), commands));
    wait_inband();
    check_live("in-band commit");

    // Random packets one at a time
    for (int i = 0; i < 150; i++) begin
      int unsigned count = $urandom_range(0, 12);
      commands.delete();
      for (int c = 0; c < count; c++) commands.push_back(random_command());
      tx_gap_pct    = $urandom_range(0, 60);
      rx_credit_pct = $urandom_range(5, 100);
      stat_slow     = $urandom_range(0, 1);
      send_inband($urandom_range(0, 7), make_packet(random_path($urandom_range(0, 16)), commands));
      wait_inband();
      if (i % 10 == 0) check_live("random in-band");
    end
    tx_gap_pct    = 0;
    rx_credit_pct = 100;
    stat_slow     = 1'b0;
    apb_read_expect(A_ERROR, m_error);
    apb_write(A_ERROR, 32'h7F, 1'b0);
    commit();
    $display("in-band basic: %0d replies", replies_checked);
  endtask

  // Refused packets execute nothing, have no reply and count once each
  task automatic test_inband_refused();
    commands_t commands;
    bytes_t    bytes;
    int unsigned errors_before;

    for (int c = 0; c < 63; c++) commands.push_back(cmd(2, route_addr(32 + c), 32'h0000_0002));

    // 64 words with N = 6 is the largest packet, one more byte is too many
    send_inband(1, make_packet(random_path(6), commands));
    wait_inband();
    send_inband(2, make_packet(random_path(7), commands));
    wait_inband();
    commands.delete();
    for (int c = 0; c < 75; c++) commands.push_back(cmd(2, route_addr(100 + c), 32'h0000_0008));
    send_inband(2, make_packet(random_path(3), commands));
    wait_inband();

    commands.delete();
    commands.push_back(cmd(2, route_addr(90), 32'h0000_0010));
    commands.push_back(cmd(2, 16'h0020, 32'h77));

    // Error end, path too long, partial command, packet shorter than its path
    errors_before = error_events;
    send_inband(4, make_packet(random_path(1), commands), 1'b1);
    bytes = make_packet(random_path(17), commands);
    send_inband(4, bytes);
    bytes = make_packet(random_path(2), commands);
    bytes.push_back(8'h01);
    send_inband(5, bytes);
    bytes = make_packet(random_path(5), commands_t'{});
    bytes = bytes[0:2];
    send_inband(6, bytes);
    send_inband(7, bytes_t'{});
    wait_inband();
    if (error_events != errors_before + 5) begin
      $fatal(1, "%0d error events for five refused packets", error_events - errors_before);
    end
    apb_read_expect(A_ERROR, m_error);
    apb_write(A_ERROR, 32'h40, 1'b0);
    check_live("refused");
    commit();
    $display("in-band refused: %0d of %0d", refused_events, refused_expected);
  endtask

  // One or two packets on every VC at once, disjoint effects, with APB
  // traffic on other entries alongside
  task automatic test_inband_concurrent();
    int unsigned rounds = 2;
    reply_order.delete();
    for (int round = 0; round < rounds; round++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        commands_t commands;
        commands.push_back(cmd(2, route_addr(128 + 16 * v + round), 32'h0000_1000 | (v + 1)));
        commands.push_back(cmd(1, route_addr(128 + 16 * v + round)));
        commands.push_back(cmd(1, 16'h0000));
        commands.push_back(cmd(2, 16'h0100 + 16'(8 * v), 32'(v * 1000 + round)));
        for (int c = 0; c < 7 * v; c++) commands.push_back(cmd(1, vn_inv_addr(v, c)));
        send_inband(v, make_packet(random_path(v + round), commands));
      end
    end
    tx_gap_pct    = 30;
    rx_credit_pct = 40;
    for (int i = 0; i < 60; i++) begin
      apb(1'b1, route_addr(64 + i % 16), 32'h0000_0100, 4'hF);
      apb(1'b0, route_addr(136 + 16 * (i % 8)), '0, 4'h0);
      apb(1'b0, 16'h2000 + 16'(4 * i), '0, 4'h0);
    end
    wait_inband();
    tx_gap_pct    = 0;
    rx_credit_pct = 100;

    // Round robin: no VC is served twice while another one waits
    if (reply_order.size() != rounds * NUM_VCS) begin
      $fatal(1, "%0d replies for %0d packets", reply_order.size(), rounds * NUM_VCS);
    end
    for (int round = 0; round < rounds; round++) begin
      bit [NUM_VCS-1:0] seen = '0;
      for (int i = 0; i < NUM_VCS; i++) seen[reply_order[round*NUM_VCS+i]] = 1'b1;
      if (seen != '1) $fatal(1, "round %0d of replies missed a VC: %b", round, seen);
    end
    commit();
    apb_write(A_ERROR, 32'h7F, 1'b0);
  endtask

  // An APB write and in-band accesses to one entry. Whatever the order, both
  // writes take effect and every read shows the last write before it.
  task automatic test_inband_contention();
    capture_raw[1] = 1'b1;
    for (int i = 0; i < 60; i++) begin
      bit        [15:0] addr = (i % 2 == 0) ? 16'h0020 : route_addr(150);
      bit        [31:0] apb_value = (i % 2 == 0) ? 32'(16'h1000 + i) : 32'h0000_0040;
      bit        [31:0] inband_value = (i % 2 == 0) ? 32'(16'h2000 + i) : 32'h0000_0080;
      commands_t        commands;
      bytes_t           reply;
      bit        [31:0] first_read;
      bit        [31:0] second_read;
      bit        [31:0] final_value;

      commands.push_back(cmd(2, addr, inband_value));
      commands.push_back(cmd(1, addr));
      commands.push_back(cmd(1, addr));
      queue_packet(1, make_packet(random_path(0), commands), 1'b0);
      repeat ($urandom_range(0, 24)) @(posedge clk);
      apb(1'b1, addr, apb_value, 4'hF);
      for (int c = 0; raw_reply[1].size() == 0; c++) begin
        if (c > 2000) $fatal(1, "no reply in the contention test");
        @(negedge clk);
      end
      reply = raw_reply[1].pop_front();
      if (reply.size() != 24) $fatal(1, "contention reply of %0d bytes", reply.size());
      first_read  = {reply[15], reply[14], reply[13], reply[12]};
      second_read = {reply[23], reply[22], reply[21], reply[20]};
      apb_check   = 1'b0;
      apb(1'b0, addr, '0, 4'h0);
      apb_check   = 1'b1;
      final_value = last_rdata;
      if (first_read != inband_value && first_read != apb_value) begin
        $fatal(1, "in-band read %h after writes %h and %h", first_read, inband_value, apb_value);
      end
      if (first_read == apb_value && second_read != apb_value) begin
        $fatal(1, "in-band reads %h then %h", first_read, second_read);
      end
      if (second_read != inband_value && second_read != apb_value) begin
        $fatal(1, "in-band read %h after writes %h and %h", second_read, inband_value, apb_value);
      end
      if (second_read == apb_value && final_value != apb_value) begin
        $fatal(1, "final value %h after the APB write was seen last", final_value);
      end
      if (final_value != apb_value && final_value != inband_value) begin
        $fatal(1, "final value %h is neither write", final_value);
      end
      if (final_value == inband_value && first_read != inband_value) begin
        $fatal(1, "in-band write lost its place: reads %h %h, final %h", first_read, second_read,
               final_value);
      end

      // The model takes the order the unit showed
      if (addr == 16'h0020) m_mcast_wait = final_value;
      else begin
        m_route[150] = final_value;
        d_route[150] = 1'b1;
      end
    end
    capture_raw[1] = 1'b0;
    commit();
  endtask

  // Port 0 going down drops a packet being received and a reply being sent
  task automatic test_inband_port_down();
    commands_t commands;
    bytes_t    bytes;

    // Down in the middle of a command packet
    for (int c = 0; c < 40; c++) commands.push_back(cmd(2, route_addr(220), 32'h0000_0001));
    queue_packet(2, make_packet(random_path(3), commands), 1'b0);
    tx_gap_pct = 50;
    while (tx_queue[2].size() > 20) @(negedge clk);
    port0_up = 1'b0;
    tx_queue[2].delete();
    repeat (10) @(negedge clk);
    port0_up   = 1'b1;
    tx_gap_pct = 0;
    commands.delete();
    commands.push_back(cmd(1, route_addr(220)));
    send_inband(2, make_packet(random_path(1), commands));
    wait_inband();

    // Down while the reply is going out, after the commands took effect
    commands.delete();
    for (int c = 0; c < 30; c++) begin
      commands.push_back(cmd(2, route_addr(221 + c % 4), 32'(32'h0000_0001 << (c % 10))));
    end
    send_inband(4, make_packet(random_path(5), commands));
    void'(expect_reply[4].pop_back());
    rx_credit_pct = 10;
    while (reply_part[4].size() < 40) @(negedge clk);
    port0_up = 1'b0;
    repeat (10) @(negedge clk);
    port0_up      = 1'b1;
    rx_credit_pct = 100;
    repeat (600) @(negedge clk);
    commands.delete();
    for (int a = 221; a < 225; a++) commands.push_back(cmd(1, route_addr(a)));
    send_inband(4, make_packet(random_path(2), commands));
    wait_inband();
    if (refused_events != refused_expected) $fatal(1, "port down counted as a refusal");
    check_live("port down");
  endtask

  // ==========================================================================
  // Scrubbing
  // ==========================================================================
  localparam int unsigned WALK_CYCLES = 1006;

  typedef enum {
    T_PORT_CTRL,
    T_TIMEOUT_SRC,
    T_TIMEOUT_SINK,
    T_BCAST,
    T_VN_MAP,
    T_ROUTE,
    T_VN_INV
  } table_e;

  // Flips one bit of a live entry by forcing the whole table for a cycle
  task automatic flip_live(table_e tbl, int unsigned index, int unsigned bit_index);
    @(negedge clk);
    case (tbl)
      T_PORT_CTRL: begin
        port_ctrl_live_t [NUM_PORTS-1:0] upset = u_cfg.u_tables.live_port_ctrl;
        upset[index][bit_index%$bits(port_ctrl_live_t)] ^= 1'b1;
        force u_cfg.u_tables.live_port_ctrl = upset;
        @(negedge clk);
        release u_cfg.u_tables.live_port_ctrl;
      end
      T_TIMEOUT_SRC, T_TIMEOUT_SINK: begin
        timeout_live_t [NUM_PORTS-1:0] upset = u_cfg.u_tables.live_timeout;
        if (tbl == T_TIMEOUT_SRC) upset[index].limits.src_stall[bit_index%TIMEOUT_W] ^= 1'b1;
        else upset[index].limits.sink_stall[bit_index%TIMEOUT_W] ^= 1'b1;
        force u_cfg.u_tables.live_timeout = upset;
        @(negedge clk);
        release u_cfg.u_tables.live_timeout;
      end
      T_BCAST: begin
        bcast_live_t [NUM_BC_CHANS-1:0] upset = u_cfg.u_tables.live_bcast;
        upset[index][bit_index%$bits(bcast_live_t)] ^= 1'b1;
        force u_cfg.u_tables.live_bcast = upset;
        @(negedge clk);
        release u_cfg.u_tables.live_bcast;
      end
      T_VN_MAP: begin
        vn_entry_t [NUM_PORTS-1:0][NUM_VCS-1:0] upset = u_cfg.u_tables.live_vn;
        upset[index/NV][index%NV][bit_index%$bits(vn_entry_t)] ^= 1'b1;
        force u_cfg.u_tables.live_vn = upset;
        @(negedge clk);
        release u_cfg.u_tables.live_vn;
      end
      T_ROUTE: begin
        route_entry_t [NUM_LOG_ADDRS-1:0] upset = u_cfg.u_tables.live_route;
        upset[index][bit_index%$bits(route_entry_t)] ^= 1'b1;
        force u_cfg.u_tables.live_route = upset;
        @(negedge clk);
        release u_cfg.u_tables.live_route;
      end
      default: begin
        vn_inv_entry_t [NUM_PORTS-1:0][NUM_VNS-1:0] upset = u_cfg.u_tables.live_vn_inv;
        upset[index/NN][index%NN][bit_index%$bits(vn_inv_entry_t)] ^= 1'b1;
        force u_cfg.u_tables.live_vn_inv = upset;
        @(negedge clk);
        release u_cfg.u_tables.live_vn_inv;
      end
    endcase
  endtask

  function automatic bit [15:0] entry_addr(table_e tbl, int unsigned index);
    case (tbl)
      T_PORT_CTRL:    return 16'(16'h0080 + 4 * index);
      T_TIMEOUT_SRC:  return 16'(16'h0100 + 8 * index);
      T_TIMEOUT_SINK: return 16'(16'h0104 + 8 * index);
      T_BCAST:        return 16'(16'h0200 + 4 * index);
      T_VN_MAP:       return 16'(16'h0400 + 4 * index);
      T_ROUTE:        return 16'(16'h0800 + 4 * index);
      default:        return 16'(16'h1000 + 4 * index);
    endcase
  endfunction

  function automatic bit entry_dirty(table_e tbl, int unsigned index);
    case (tbl)
      T_PORT_CTRL:    return d_port_ctrl[index];
      T_TIMEOUT_SRC:  return d_timeout[index][0];
      T_TIMEOUT_SINK: return d_timeout[index][1];
      T_BCAST:        return d_bcast[index];
      T_VN_MAP:       return d_vn_map[index/NV][index%NV];
      T_ROUTE:        return d_route[index];
      default:        return d_inv[index/NN][index%NN];
    endcase
  endfunction

  function automatic void clear_live(table_e tbl, int unsigned index);
    case (tbl)
      T_PORT_CTRL:    l_port_ctrl[index] = 0;
      T_TIMEOUT_SRC:  l_timeout[index][0] = 0;
      T_TIMEOUT_SINK: l_timeout[index][1] = 0;
      T_BCAST:        l_bcast[index] = 0;
      T_VN_MAP:       l_vn_map[index/NV][index%NV] = 0;
      T_ROUTE:        l_route[index] = 0;
      default:        l_inv[index/NN][index%NN] = 0;
    endcase
  endfunction

  int unsigned scrub_count = 0;

  // Upset one entry and wait for the repair. A clean entry gets its shadow
  // value back, one with an uncommitted write is cleared.
  task automatic scrub_one(table_e tbl, int unsigned index, int unsigned bit_index,
                           bit busy = 1'b0);
    int unsigned errors_before = error_events;
    bit          clear = entry_dirty(tbl, index);
    int unsigned start;
    flip_live(tbl, index, bit_index);
    start = cycle;

    // Table writes and commits while the walk goes on, away from the entry
    if (busy) begin
      repeat (3) begin
        repeat ($urandom_range(50, 300)) @(posedge clk);
        apb(1'b1, route_addr(80 + $urandom_range(0, 15)), 32'h0000_0002, 4'hF);
        apb(1'b1, 16'h0004, 32'h1, 4'hF);
      end
    end
    while (cycle - start < 2 * WALK_CYCLES) @(negedge clk);
    if (clear) clear_live(tbl, index);
    scrub_count++;
    m_error[4]   = 1'b1;
    m_scrub_info = {8'(scrub_count), 7'b0, clear, entry_addr(tbl, index)};
    check_live("scrub");
    apb_read_expect(16'h0030, m_scrub_info);
    apb_read_expect(A_ERROR, m_error);
    if (error_events != errors_before + 1) begin
      $fatal(1, "%0d interrupt events for one scrub repair", error_events - errors_before);
    end
  endtask

  task automatic test_scrub();
    // Clean entries are restored, then entries with an uncommitted write
    // are cleared, then random entries are upset while commits go on
    table_e tbls[] = '{
        T_ROUTE,
        T_ROUTE,
        T_ROUTE,
        T_VN_MAP,
        T_VN_MAP,
        T_VN_INV,
        T_VN_INV,
        T_VN_INV,
        T_TIMEOUT_SRC,
        T_TIMEOUT_SINK,
        T_TIMEOUT_SINK,
        T_PORT_CTRL,
        T_PORT_CTRL,
        T_BCAST,
        T_BCAST,
        T_ROUTE,
        T_TIMEOUT_SINK,
        T_TIMEOUT_SRC,
        T_PORT_CTRL,
        T_BCAST,
        T_VN_INV,
        T_VN_MAP
    };
    int unsigned indices[] = '{
        33,
        255,
        32,
        79,
        0,
        9 * 64 + 60,
        639,
        0,
        9,
        9,
        0,
        9,
        0,
        31,
        0,
        33,
        4,
        4,
        5,
        3,
        9 * 64 + 61,
        79
    };
    int unsigned bits[] = '{4, 25, 0, 3, 7, 1, 4, 2, 12, 0, 19, 3, 8, 17, 0, 2, 5, 5, 0, 9, 0, 6};
    int unsigned directed = tbls.size();

    // Values worth restoring
    apb_write(route_addr(33), 32'h0000_1030, 1'b0);
    apb_write(route_addr(255), 32'h0200_0200, 1'b0);
    apb_write(16'h0100 + 8 * 9, 32'h0000_1234, 1'b0);
    apb_write(16'h0104 + 8 * 9, 32'h000F_0001, 1'b0);
    apb_write(16'h0200 + 4 * 31, 32'h03FE_0401, 1'b0);
    apb_write(vn_map_addr(9, 7), 32'h13C, 1'b0);
    commit();


    for (int i = 0; i < directed + 12; i++) begin
      table_e      tbl;
      int unsigned index;
      int unsigned bit_index;
      if (i == 15) begin
        apb_write(route_addr(33), 32'h0000_1300, 1'b0);
        apb_write(16'h0104 + 8 * 4, 32'h0000_0777, 1'b0);
        apb_write(16'h0080 + 4 * 5, 32'h0000_2001, 1'b0);
        apb_write(16'h0200 + 4 * 3, 32'h0006_0101, 1'b0);
        apb_write(vn_map_addr(9, 7), 32'h13D, 1'b0);
      end
      if (i == directed) commit();
      if (i < directed) begin
        tbl       = tbls[i];
        index     = indices[i];
        bit_index = bits[i];
      end else begin
        tbl = table_e'($urandom_range(0, 6));
        case (tbl)
          T_BCAST:  index = $urandom_range(0, 31);
          T_VN_MAP: index = $urandom_range(0, 79);
          T_ROUTE:  index = $urandom_range(96, 255);
          T_VN_INV: index = $urandom_range(0, 639);
          default:  index = $urandom_range(0, 9);
        endcase
        bit_index = $urandom_range(0, 40);
      end
      scrub_one(tbl, index, bit_index, i >= directed);
    end
    apb_write(A_ERROR, 32'h10, 1'b0);
    commit();
    $display("scrub repairs %0d", scrub_count);
  endtask

  // ==========================================================================
  // Random table traffic
  // ==========================================================================
  function automatic bit [31:0] random_route_word();
    bit [9:0] ports;
    bit [9:0] del;
    case ($urandom_range(
        0, 3
    ))
      0:       ports = '0;
      1, 2:    ports = 10'(1 << $urandom_range(0, 9));
      default: ports = 10'($urandom);
    endcase
    del = ($urandom_range(0, 4) == 0) ? 10'($urandom) : ports & 10'($urandom);
    return ($urandom & ~MASK_ROUTE) | {6'b0, del, 2'b0, 2'($urandom), 2'b0, ports};
  endfunction

  // Message registers, send pulse, flag clears by lane and read back
  task automatic test_broadcast_regs();
    apb(1'b1, 16'h0040, 32'h0302_0107, 4'hF);
    apb(1'b1, 16'h0044, 32'h0706_0504, 4'hF);
    apb(1'b1, 16'h0048, 32'hFFFF_0908, 4'hF);
    check_live("BC_TX2 write");
    apb(1'b1, 16'h0048, 32'h0000_AA55, 4'b0001);
    check_live("BC_TX2 partial write");
    apb(1'b1, 16'h0034, 32'hFFFF_FFFF, 4'hF);
    apb(1'b1, 16'h0034, 32'h0000_0300, 4'b0001);
    apb(1'b1, 16'h0034, 32'h0000_0300, 4'b0010);
    apb(1'b1, 16'h0028, 32'h0000_0001, 4'hF);
    repeat (8) begin
      apb(1'b0, 16'h0028, '0, 4'h0);
      apb(1'b0, 16'h002C, '0, 4'h0);
      apb(1'b0, 16'h0034, '0, 4'h0);
      apb(1'b0, 16'h0050, '0, 4'h0);
      apb(1'b0, 16'h0054, '0, 4'h0);
      apb(1'b0, 16'h0058, '0, 4'h0);
    end
    if (sends_seen == 0 || clears_seen == 0) begin
      $fatal(1, "no BC_TX send (%0d) or BABBLE clear (%0d) was seen", sends_seen, clears_seen);
    end
    $display("broadcast sends %0d, BABBLE clears %0d", sends_seen, clears_seen);
  endtask

  // A flag set in the cycle in which a clearing write completes stays set,
  // and a flag that already reads 1 in that cycle is cleared. The race
  // setting changes at a falling edge, away from the edge at which the
  // access before it completes.
  task automatic set_babble_race(race_e race);
    @(negedge clk);
    babble_race = race;
  endtask

  task automatic set_error_race(race_e race);
    @(negedge clk);
    error_race = race;
  endtask

  task automatic test_clear_race();
    babble_race_mask = 10'h004;
    set_babble_race(RACE_DONE);
    apb_write(16'h0034, 32'h0000_03FF, 1'b0);
    apb_read_expect(16'h0034, 32'h0000_0004);
    set_babble_race(RACE_SETUP);
    apb_write(16'h0034, 32'h0000_03FF, 1'b0);
    apb_read_expect(16'h0034, 32'h0000_0000);
    set_babble_race(RACE_OFF);

    apb_write(A_ERROR, 32'h7F, 1'b0);
    set_error_race(RACE_DONE);
    apb_write(A_ERROR, 32'h7F, 1'b0);
    set_error_race(RACE_OFF);
    m_error[5] = 1'b1;
    apb_read_expect(A_ERROR, 32'h20);
    set_error_race(RACE_SETUP);
    apb_write(A_ERROR, 32'h7F, 1'b0);
    set_error_race(RACE_OFF);
    apb_read_expect(A_ERROR, 32'h00);
  endtask

  task automatic test_random();
    for (int op = 0; op < RANDOM_OPS; op++) begin
      int unsigned        kind = $urandom_range(0, 99);
      bit          [ 3:0] strb = ($urandom_range(0, 19) == 0) ? 4'($urandom) : 4'hF;
      bit          [31:0] data = $urandom;
      bit          [15:0] addr;
      bit                 write = 1'b1;

      if (kind < 30) begin
        int p = ($urandom_range(0, 15) == 0) ? $urandom_range(10, 31) : $urandom_range(0, 9);
        addr = 16'(16'h0400 + 4 * (p * 8 + $urandom_range(0, 7)));
        data = ($urandom & 32'hFFFF_FEC0) | ($urandom_range(0, 3) != 0 ? 32'h100 : 32'h0) |
            32'($urandom_range(0, 11));
      end else if (kind < 50) begin
        addr = route_addr($urandom_range(0, 255));
        data = random_route_word();
      end else if (kind < 56) begin
        addr = 16'(16'h0080 + 4 * $urandom_range(0, 11));
        data = ($urandom & ~32'h7F00) | (32'($urandom_range(100, 127)) << 8);
      end else if (kind < 62) begin
        addr = 16'(16'h0100 + 4 * $urandom_range(0, 21));
      end else if (kind < 68) begin
        addr = 16'(16'h0200 + 4 * $urandom_range(0, 33));
      end else if (kind < 82) begin
        write = 1'b0;
        case ($urandom_range(
            0, 3
        ))
          0:       addr = vn_inv_addr($urandom_range(0, 9), $urandom_range(0, 63));
          1:       addr = 16'(16'h0400 + 4 * $urandom_range(0, 79));
          2:       addr = route_addr($urandom_range(0, 255));
          default: addr = 16'(4 * $urandom_range(0, 1023));
        endcase
      end else if (kind < 88) begin
        addr  = 16'(4 * $urandom_range(0, 31));
        write = 1'($urandom);
        if (addr == 16'h0004) data[0] = 1'b0;
      end else if (kind < 90) begin
        addr  = 16'(16'h2000 + 4 * $urandom_range(0, 1023));
        write = 1'($urandom);
      end else if (kind < 93) begin
        apb(1'b0, 16'h000C, '0, 4'h0);
        continue;
      end else begin
        commit();
        continue;
      end
      apb(write, addr, data, write ? strb : 4'h0);
    end
    commit();
    sweep_reads(16'h0080, 16'h0BFC);
    sweep_reads(16'h1000, 16'h19FC);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no result after %0d cycles", WATCHDOG_CYCLES);
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    clk                    = 1'b0;
    rst_n                  = 1'b1;
    psel                   = 1'b0;
    penable                = 1'b0;
    pwrite                 = 1'b0;
    paddr                  = '0;
    pwdata                 = '0;
    pstrb                  = '0;
    pprot                  = '0;
    integrity_pulse        = '0;
    babble_random          = '0;
    model_reset();

    // Reset falls after time 0, so that every asynchronous reset sees an edge
    // whatever the initial values
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    if (pready !== 1'b0) $fatal(1, "PREADY high in reset");
    #1 rst_n = 1'b1;

    check_live("reset");
    sweep_reads(16'h0000, 16'h1FFC);
    test_control_access();
    test_vn_map();
    test_route_port_ctrl();
    test_strobe();
    test_commit_only_written();
    test_forwarded();
    test_integrity();
    test_inband_basic();
    test_inband_refused();
    test_inband_concurrent();
    test_inband_contention();
    test_inband_port_down();
    test_scrub();
    test_reset_in_access();
    test_random();
    test_broadcast_regs();
    test_clear_race();

    if (refused_events != refused_expected) begin
      $fatal(1, "%0d refused packets counted, expected %0d", refused_events, refused_expected);
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      if (expect_reply[v].size() != 0) $fatal(1, "reply on VC %0d never came", v);
    end
    $display("accesses %0d, live table checks %0d, in-band replies %0d, refused %0d", accesses,
             live_checks, replies_checked, refused_events);
    $display("TEST PASSED");
    $finish;
  end

endmodule
