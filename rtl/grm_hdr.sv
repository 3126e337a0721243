// ============================================================================
// grm_hdr.sv : address decode and routing table lookups
// ============================================================================

module grm_hdr
  import grm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [NUM_PORTS-1:0][NUM_VCS-1:0]      ibuf_hdr_req_valid,
    input  logic [NUM_PORTS-1:0][NUM_VCS-1:0][7:0] ibuf_hdr_req_addr_byte,
    output logic [NUM_PORTS-1:0][NUM_VCS-1:0]      hdr_ibuf_ack,

    input vn_entry_t     [    NUM_PORTS-1:0][NUM_VCS-1:0] cfg_hdr_vn_table,
    input vn_inv_entry_t [    NUM_PORTS-1:0][NUM_VNS-1:0] cfg_hdr_vn_inv,
    input route_entry_t  [NUM_LOG_ADDRS-1:0]              cfg_hdr_route,
    input logic          [ COMMIT_CNT_W-1:0]              cfg_hdr_commit_cnt,

    output lookup_res_t [NUM_LOOKUPS-1:0] hdr_conn_result
);

  localparam int unsigned NUM_REQS = NUM_IN_VCS;
  localparam int unsigned WIDE_REQS = 2 * NUM_REQS;
  localparam int unsigned VN_ENTRY_W = $bits(vn_entry_t);
  localparam int unsigned INV_W = $bits(vn_inv_entry_t);
  localparam int unsigned ROUTE_W = $bits(route_entry_t);

  // ==========================================================================
  // Lookup selection
  // ==========================================================================
  // Contended requests are arbitrated a cycle ahead of their lookup, so the
  // round robin and the table reads never share a cycle. A request that is
  // alone while no pick is held is looked up in its own cycle, which keeps
  // the unloaded latency. A held pick whose request has gone is dropped.
  logic [   NUM_REQS-1:0]               req_flat;
  logic [NUM_LOOKUPS-1:0][NUM_REQS-1:0] pick_q;
  logic [NUM_LOOKUPS-1:0]               pick_valid_q;
  logic                                 pick_held;
  logic                                 req_alone;
  logic                                 lone_take;
  logic [NUM_LOOKUPS-1:0][NUM_REQS-1:0] serve;
  logic [NUM_LOOKUPS-1:0]               serve_valid;
  logic [NUM_LOOKUPS-1:0][NUM_REQS-1:0] sel;

  assign req_flat  = ibuf_hdr_req_valid;
  assign pick_held = |pick_valid_q;
  assign req_alone = (req_flat != '0) && ((req_flat & (req_flat - 1'b1)) == '0);
  assign lone_take = !pick_held && req_alone;

  for (genvar k = 0; k < NUM_LOOKUPS; k++) begin : g_serve
    assign serve[k] = pick_q[k] & req_flat;
  end

  // Lookup 0 reads through the request vector when no pick is held, and its
  // result counts only for a lone request
  assign sel[0]         = pick_held ? pick_q[0] : req_flat;
  assign serve_valid[0] = pick_held ? |serve[0] : req_alone;

  for (genvar k = 1; k < NUM_LOOKUPS; k++) begin : g_sel
    assign sel[k]         = pick_q[k];
    assign serve_valid[k] = |serve[k];
  end

  always_comb begin
    hdr_ibuf_ack = lone_take ? req_flat : '0;
    for (int unsigned k = 0; k < NUM_LOOKUPS; k++) begin
      hdr_ibuf_ack = hdr_ibuf_ack | serve[k];
    end
  end

  // ==========================================================================
  // Round robin, two picks per cycle
  // ==========================================================================
  // The pointer is kept as a mask of the flat indices at or after it. The
  // requests at or after the pointer form the low half of a doubled vector
  // and the rest the high half, so the two lowest set bits of that vector
  // are the two picks in rotated order.
  logic [   NUM_REQS-1:0]                arb_req;
  logic [   NUM_REQS-1:0]                rr_mask;
  logic [   NUM_REQS-1:0]                rr_mask_next;
  logic [  WIDE_REQS-1:0]                req_wide;
  logic [  WIDE_REQS-1:0]                seen_one;
  logic [  WIDE_REQS-1:0]                seen_two;
  logic [  WIDE_REQS-1:0]                before_one;
  logic [  WIDE_REQS-1:0]                before_two;
  logic [NUM_LOOKUPS-1:0][WIDE_REQS-1:0] pick_wide;
  logic [NUM_LOOKUPS-1:0][ NUM_REQS-1:0] pick;
  logic [NUM_LOOKUPS-1:0]                pick_valid;

  // Held picks are served in this cycle and take no part. A lone request
  // taken at once is picked as well, which leaves a pick without a request
  // in the next cycle, but keeps the arbiter off the lone-request decode.
  assign arb_req  = req_flat & ~(pick_q[0] | pick_q[1]);
  assign req_wide = {arb_req & ~rr_mask, arb_req & rr_mask};

  // Prefix counts saturating at two, log depth
  always_comb begin
    logic [WIDE_REQS-1:0] one_step;
    logic [WIDE_REQS-1:0] two_step;

    seen_one = req_wide;
    seen_two = '0;
    for (int unsigned step = 1; step < WIDE_REQS; step = step * 2) begin
      one_step = seen_one;
      two_step = seen_two;
      for (int unsigned i = step; i < WIDE_REQS; i++) begin
        two_step[i] = seen_two[i] | seen_two[i-step] | (seen_one[i] & seen_one[i-step]);
        one_step[i] = seen_one[i] | seen_one[i-step];
      end
      seen_one = one_step;
      seen_two = two_step;
    end
  end

  assign before_one   = {seen_one[WIDE_REQS-2:0], 1'b0};
  assign before_two   = {seen_two[WIDE_REQS-2:0], 1'b0};

  assign pick_wide[0] = req_wide & ~before_one;
  assign pick_wide[1] = req_wide & before_one & ~before_two;

  for (genvar k = 0; k < NUM_LOOKUPS; k++) begin : g_pick
    assign pick[k]       = pick_wide[k][NUM_REQS-1:0] | pick_wide[k][WIDE_REQS-1:NUM_REQS];
    assign pick_valid[k] = |pick[k];
  end

  // Pointer moves past the last pick, read from the same prefix counts
  logic [WIDE_REQS-1:0] after_last;

  assign after_last = pick_valid[1] ? before_two : before_one;
  assign rr_mask_next = after_last[NUM_REQS] ? after_last[NUM_REQS-1:0] :
      after_last[WIDE_REQS-1:NUM_REQS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_mask <= '1;
    end else if (pick_valid[0]) begin
      rr_mask <= rr_mask_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_q       <= '0;
      pick_valid_q <= '0;
    end else begin
      pick_q       <= pick;
      pick_valid_q <= pick_valid;
    end
  end

  // ==========================================================================
  // Route entry checks
  // ==========================================================================
  // Parity and legality of every live route entry are found ahead of the
  // address select, so that a lookup selects one bit of each instead of
  // checking the selected entry after it.
  logic [NUM_LOG_ADDRS-1:0] route_entry_good;
  logic [NUM_LOG_ADDRS-1:0] route_entry_valid;

  for (genvar a = 0; a < NUM_LOG_ADDRS; a++) begin : g_route_check
    route_entry_t entry;

    assign entry = cfg_hdr_route[a];
    assign route_entry_good[a] = !(^entry);
    assign route_entry_valid[a] = (entry.ports != '0) && (entry.mode != MODE_RSVD) &&
        ((entry.mode != MODE_SINGLE) || ((entry.ports & (entry.ports - 1'b1)) == '0));
  end

  // ==========================================================================
  // Lookups
  // ==========================================================================
  for (genvar k = 0; k < NUM_LOOKUPS; k++) begin : g_lookup
    logic         [   VN_ENTRY_W-1:0][     NUM_REQS-1:0] vn_column;
    logic         [              7:0][     NUM_REQS-1:0] addr_column;
    logic         [       PORT_W-1:0][     NUM_REQS-1:0] port_column;
    logic         [         VC_W-1:0][     NUM_REQS-1:0] vc_column;
    logic         [   VN_ENTRY_W-1:0]                    vn_bits;
    vn_entry_t                                           vn_entry;
    logic         [              7:0]                    addr_byte;
    logic         [       PORT_W-1:0]                    in_port;
    logic         [         VC_W-1:0]                    in_vc;
    logic         [      NUM_VNS-1:0]                    vn_sel;
    logic         [NUM_LOG_ADDRS-1:0]                    route_sel;
    logic         [      ROUTE_W-1:0][NUM_LOG_ADDRS-1:0] route_column;
    logic         [      ROUTE_W-1:0]                    route_bits;
    // The parity of the entry is checked ahead of the select
    // verilator lint_off UNUSEDSIGNAL
    route_entry_t                                        route;
    // verilator lint_on UNUSEDSIGNAL
    logic         [    NUM_PORTS-1:0][        INV_W-1:0] inv_bits;
    logic         [    NUM_PORTS-1:0]                    has_vc;
    logic         [    NUM_PORTS-1:0][         VC_W-1:0] inv_vc;
    logic                                                vn_good;
    logic                                                is_path;
    logic                                                is_bad_path;
    logic                                                route_good;
    logic                                                route_valid;
    logic         [    NUM_PORTS-1:0]                    candidates;
    logic         [    NUM_PORTS-1:0]                    reachable;
    route_mode_e                                         mode;
    lookup_err_e                                         err;
    lookup_res_t                                         result_next;
    lookup_res_t                                         result_q;

    // Input VC fields, AND-OR on the one-hot pick
    for (genvar i = 0; i < NUM_REQS; i++) begin : g_req
      localparam int unsigned REQ_PORT = i / NUM_VCS;
      localparam int unsigned REQ_VC = i % NUM_VCS;

      for (genvar b = 0; b < VN_ENTRY_W; b++) begin : g_vn_bit
        assign vn_column[b][i] = cfg_hdr_vn_table[REQ_PORT][REQ_VC][b] & sel[k][i];
      end
      for (genvar b = 0; b < 8; b++) begin : g_addr_bit
        assign addr_column[b][i] = ibuf_hdr_req_addr_byte[REQ_PORT][REQ_VC][b] & sel[k][i];
      end
      for (genvar b = 0; b < PORT_W; b++) begin : g_port_bit
        assign port_column[b][i] = REQ_PORT[b] & sel[k][i];
      end
      for (genvar b = 0; b < VC_W; b++) begin : g_vc_bit
        assign vc_column[b][i] = REQ_VC[b] & sel[k][i];
      end
    end

    for (genvar b = 0; b < VN_ENTRY_W; b++) begin : g_vn_or
      assign vn_bits[b] = |vn_column[b];
    end
    for (genvar b = 0; b < 8; b++) begin : g_addr_or
      assign addr_byte[b] = |addr_column[b];
    end
    for (genvar b = 0; b < PORT_W; b++) begin : g_port_or
      assign in_port[b] = |port_column[b];
    end
    for (genvar b = 0; b < VC_W; b++) begin : g_vc_or
      assign in_vc[b] = |vc_column[b];
    end

    assign vn_entry = vn_entry_t'(vn_bits);

    // Route entry, AND-OR on the decoded address
    for (genvar a = 0; a < NUM_LOG_ADDRS; a++) begin : g_route
      assign route_sel[a] = (a >= FIRST_LOG_ADDR) && (addr_byte == 8'(a));
      for (genvar b = 0; b < ROUTE_W; b++) begin : g_route_bit
        assign route_column[b][a] = cfg_hdr_route[a][b] & route_sel[a];
      end
    end

    for (genvar b = 0; b < ROUTE_W; b++) begin : g_route_or
      assign route_bits[b] = |route_column[b];
    end

    assign route = route_entry_t'(route_bits);

    // Inverse VN tables of every port, AND-OR on the decoded VN
    for (genvar n = 0; n < NUM_VNS; n++) begin : g_vn_sel
      assign vn_sel[n] = vn_entry.vn == VN_W'(n);
    end

    for (genvar q = 0; q < NUM_PORTS; q++) begin : g_inv
      logic          [INV_W-1:0][NUM_VNS-1:0] inv_column;
      vn_inv_entry_t                          inv_entry;

      for (genvar b = 0; b < INV_W; b++) begin : g_inv_bit
        for (genvar n = 0; n < NUM_VNS; n++) begin : g_inv_vn
          assign inv_column[b][n] = cfg_hdr_vn_inv[q][n][b] & vn_sel[n];
        end
        assign inv_bits[q][b] = |inv_column[b];
      end

      assign inv_entry = vn_inv_entry_t'(inv_bits[q]);
      assign has_vc[q] = inv_entry.valid && !(^inv_entry);
      assign inv_vc[q] = inv_entry.vc;
    end

    // Address decode and error class
    assign vn_good = !(^vn_entry);
    assign is_path = addr_byte < 8'(NUM_PORTS);
    assign is_bad_path = !is_path && (addr_byte < 8'(FIRST_LOG_ADDR));
    assign route_good = |(route_entry_good & route_sel);
    assign route_valid = |(route_entry_valid & route_sel);

    always_comb begin
      candidates = is_path ? NUM_PORTS'(1) << addr_byte : route.ports;
      mode       = is_path ? MODE_SINGLE : route.mode;
      reachable  = candidates & has_vc;

      if (!vn_good) begin
        err = LKERR_PARITY;
      end else if (!vn_entry.valid) begin
        err = LKERR_UNMAPPED;
      end else if (is_bad_path) begin
        err = LKERR_BAD_PATH;
      end else if (!is_path && !route_good) begin
        err = LKERR_PARITY;
      end else if (!is_path && !route_valid) begin
        err = LKERR_BAD_ROUTE;
      end else if ((mode == MODE_GAR) ? (reachable == '0) : (reachable != candidates)) begin
        err = LKERR_NO_VC;
      end else begin
        err = LKERR_NONE;
      end
    end

    always_comb begin
      result_next            = '0;
      result_next.valid      = serve_valid[k];
      result_next.in_port    = in_port;
      result_next.in_vc      = in_vc;
      result_next.mode       = mode;
      result_next.err        = err;
      result_next.commit_tag = cfg_hdr_commit_cnt;
      result_next.vn         = vn_entry.vn;
      if (err == LKERR_NONE) begin
        result_next.ports    = reachable;
        result_next.del_mask = is_path ? candidates : route.del_mask;
        for (int unsigned q = 0; q < NUM_PORTS; q++) begin
          result_next.out_vc[q] = reachable[q] ? inv_vc[q] : '0;
        end
      end
    end

    // Result register
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        result_q.valid <= 1'b0;
      end else begin
        result_q.valid <= result_next.valid;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        result_q.in_port    <= '0;
        result_q.in_vc      <= '0;
        result_q.mode       <= MODE_SINGLE;
        result_q.ports      <= '0;
        result_q.out_vc     <= '0;
        result_q.del_mask   <= '0;
        result_q.err        <= LKERR_NONE;
        result_q.commit_tag <= '0;
        result_q.vn         <= '0;
      end else if (serve_valid[k]) begin
        result_q.in_port    <= result_next.in_port;
        result_q.in_vc      <= result_next.in_vc;
        result_q.mode       <= result_next.mode;
        result_q.ports      <= result_next.ports;
        result_q.out_vc     <= result_next.out_vc;
        result_q.del_mask   <= result_next.del_mask;
        result_q.err        <= result_next.err;
        result_q.commit_tag <= result_next.commit_tag;
        result_q.vn         <= result_next.vn;
      end
    end

    assign hdr_conn_result[k] = result_q;
  end

endmodule
