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
  logic rst_n;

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
  logic           [ COMMIT_CNT_W-1:0]              cfg_commit_cnt;
  logic           [ MCAST_WAIT_W-1:0]              cfg_mcast_wait;
  logic           [              4:0]              cfg_time_chan;
  logic           [    NUM_PORTS-1:0]              ibuf_cfg_integrity_err;

  logic                                            cfg_bcst_time_enable;
  logic           [   BC_QUIET_W-1:0]              cfg_bcst_quiet;
  logic                                            cfg_bcst_send;
  bc_msg_t                                         cfg_bcst_send_msg;
  logic           [    NUM_PORTS-1:0]              cfg_bcst_babble_clear;
  logic           [    NUM_PORTS-1:0]              bcst_cfg_babble;
  logic           [ BC_PAYLOAD_W-1:0]              bcst_cfg_time;
  bc_msg_t                                         bcst_cfg_rx_msg;

  logic                                            cfg_stat_req;
  logic                                            cfg_stat_write;
  logic           [   APB_ADDR_W-1:0]              cfg_stat_addr;
  logic           [             31:0]              cfg_stat_wdata;
  logic                                            stat_cfg_ready;
  logic                                            stat_cfg_error;
  logic           [             31:0]              stat_cfg_rdata;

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
      .cfg_commit_cnt        (cfg_commit_cnt),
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
      .port_up               ('0),
      .ibuf_cfg_integrity_err(ibuf_cfg_integrity_err),
      .cfg_stat_req          (cfg_stat_req),
      .cfg_stat_write        (cfg_stat_write),
      .cfg_stat_addr         (cfg_stat_addr),
      .cfg_stat_wdata        (cfg_stat_wdata),
      .cfg_stat_strb         (),
      .cfg_stat_error_event  (),
      .stat_cfg_ready        (stat_cfg_ready),
      .stat_cfg_error        (stat_cfg_error),
      .stat_cfg_rdata        (stat_cfg_rdata)
  );

  // Counter unit stand-in: read data is derived from the address
  assign stat_cfg_rdata = {~cfg_stat_addr, cfg_stat_addr};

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
    l_port_ctrl  = m_port_ctrl;
    l_timeout    = m_timeout;
    l_bcast      = m_bcast;
    l_vn_map     = m_vn_map;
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

  // The inverse is derived from the VN table rather than tracked
  function automatic bit [31:0] inv_word(bit live, int p, int n);
    for (int v = 0; v < NV; v++) begin
      bit [31:0] word = live ? l_vn_map[p][v] : m_vn_map[p][v];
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
      if (mapped) rdata = inv_word(1'b0, idx / NN, idx % NN);
    end else begin
      case (a)
        16'h0000: begin
          read_only = 1'b1;
          rdata     = 32'h4752_0100;
        end
        16'h0004:                                                   ;
        16'h0008: begin
          read_only = 1'b1;
          rdata     = m_commit_cnt;
        end
        16'h000C: begin
          read_only = 1'b1;
          rdata     = any_dirty() ? 32'h0001_0000 : 32'h0;
        end
        16'h0010:                                                   rdata = m_error;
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
        16'h0030:                                                   read_only = 1'b1;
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
        16'h0034:                                                   rdata = 32'(bcst_cfg_babble);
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
        default:                                                    mapped = 1'b0;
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

  task automatic check_live(string where);
    @(negedge clk);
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
        bit            [31:0] word = inv_word(1'b1, p, n);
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
    if (cfg_commit_cnt !== m_commit_cnt[15:0]) begin
      $fatal(1, "%s: commit count %0d, expected %0d", where, cfg_commit_cnt, m_commit_cnt);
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
  endtask

  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // APB master
  // ==========================================================================
  int unsigned        accesses = 0;
  bit                 expect_stat = 1'b0;
  bit                 last_err;
  bit          [31:0] last_rdata;

  // Send and flag-clear pulses of the broadcast registers, expected only in
  // the last cycle of an accepted write to BC_TX2 or BABBLE
  bit          [15:0] cur_addr;
  bit                 cur_write;
  bit          [31:0] cur_wdata;
  bit          [ 3:0] cur_strb;
  bit                 cur_err;
  int unsigned        sends_seen = 0;
  int unsigned        clears_seen = 0;

  always @(negedge clk) begin
    bit                 done;
    bit                 exp_send;
    bit [NUM_PORTS-1:0] exp_clear;

    done      = rst_n && psel && penable && pready && cur_write && !cur_err;
    exp_send  = done && {cur_addr[15:2], 2'b00} == 16'h0048;
    exp_clear = (done && {cur_addr[15:2], 2'b00} == 16'h0034) ?
                cur_wdata[NUM_PORTS-1:0] & lanes(cur_strb) : '0;
    if (cfg_bcst_send !== exp_send) begin
      $fatal(1, "BC_TX send pulse %b, expected %b (address %h)", cfg_bcst_send, exp_send,
             cur_addr);
    end
    if (cfg_bcst_babble_clear !== exp_clear) begin
      $fatal(1, "BABBLE clear %b, expected %b (address %h)", cfg_bcst_babble_clear, exp_clear,
             cur_addr);
    end
    if (exp_send) sends_seen++;
    if (exp_clear != '0) clears_seen++;
  end

  // Only the access phase of a forwarded access may reach the counter unit
  always @(negedge clk) begin
    if (cfg_stat_req) begin
      if (!expect_stat || !psel || !penable) $fatal(1, "cfg_stat_req outside a forwarded access");
      if (cfg_stat_addr !== paddr || cfg_stat_write !== pwrite ||
          (pwrite && cfg_stat_wdata !== pwdata)) begin
        $fatal(1, "forwarded access carries the wrong address, direction or data");
      end
    end
  end

  task automatic apb(input bit write, input bit [15:0] addr, input bit [31:0] wdata,
                     input bit [3:0] strb);
    bit          [31:0] exp_rdata;
    bit                 exp_err;
    bit                 fwd = is_forwarded(addr);
    int unsigned        wait_cycles = fwd ? $urandom_range(0, 3) : 0;
    int unsigned        waited = 0;
    bit                 stat_err = $urandom_range(0, 1) == 1;

    // Broadcast unit stand-in, stable for the access
    bcst_cfg_babble = NUM_PORTS'($urandom());
    bcst_cfg_time   = {$urandom(), $urandom()};
    bcst_cfg_rx_msg = {16'($urandom()), $urandom(), $urandom()};

    model_access(write, addr, wdata, strb, stat_err, exp_rdata, exp_err);
    cur_addr  = addr;
    cur_write = write;
    cur_wdata = wdata;
    cur_strb  = strb;
    cur_err   = exp_err;

    @(posedge clk);
    psel           <= 1'b1;
    penable        <= 1'b0;
    pwrite         <= write;
    paddr          <= addr;
    pwdata         <= wdata;
    pstrb          <= strb;
    pprot          <= 3'($urandom);
    stat_cfg_error <= stat_err;
    stat_cfg_ready <= fwd ? 1'b0 : 1'($urandom);

    @(posedge clk);
    penable <= 1'b1;
    expect_stat = fwd;
    stat_cfg_ready <= fwd ? wait_cycles == 0 : 1'($urandom);
    forever begin
      @(posedge clk);
      if (pready) break;
      waited++;
      if (waited > 8) $fatal(1, "access to %h never completes", addr);
      stat_cfg_ready <= fwd ? waited == wait_cycles : 1'($urandom);
    end
    last_err   = pslverr;
    last_rdata = prdata;
    psel    <= 1'b0;
    penable <= 1'b0;
    expect_stat = 1'b0;

    if (waited != wait_cycles) begin
      $fatal(1, "access to %h took %0d wait states, expected %0d", addr, waited, wait_cycles);
    end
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
    ibuf_cfg_integrity_err <= 10'h040;
    @(posedge clk);
    ibuf_cfg_integrity_err <= '0;
    m_error[5] = 1'b1;
    apb_read_expect(A_ERROR, m_error);
    apb_write(A_ERROR, 32'h20, 1'b0);
    apb_read_expect(A_ERROR, m_error);
  endtask

  // Reset lands in the access phase of a write, which is held and then
  // completes in the first cycle after release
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
    if (pready !== 1'b1 || pslverr !== 1'b0) begin
      $fatal(1, "held write did not complete in the first cycle after reset");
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
    if (pready !== 1'b1 || pslverr !== 1'b0 || prdata !== 32'd64) begin
      $fatal(1, "read in the first cycle after reset: ready %b error %b data %h", pready, pslverr,
             prdata);
    end
    psel    <= 1'b0;
    penable <= 1'b0;
    sweep_reads(16'h0000, 16'h0BFC);
    check_live("after second reset");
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
    rst_n                  = 1'b0;
    psel                   = 1'b0;
    penable                = 1'b0;
    pwrite                 = 1'b0;
    paddr                  = '0;
    pwdata                 = '0;
    pstrb                  = '0;
    pprot                  = '0;
    stat_cfg_ready         = 1'b0;
    stat_cfg_error         = 1'b0;
    ibuf_cfg_integrity_err = '0;
    model_reset();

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
    test_reset_in_access();
    test_random();
    test_broadcast_regs();

    $display("accesses %0d, live table checks %0d", accesses, live_checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
