// ============================================================================
// tb_hdr.sv : grm_hdr lookups against a table model
// ============================================================================

module tb_hdr;
  import grm_pkg::*;

  localparam int unsigned NUM_CYCLES = 20000;
  localparam int unsigned WATCHDOG = 40000;
  localparam int unsigned TABLE_PERIOD = 700;

  logic                                                clk;
  // rst_n starts high, so that the first reset is a falling edge that the
  // asynchronous resets of the unit see
  logic                                                rst_n = 1'b1;

  logic          [    NUM_PORTS-1:0][NUM_VCS-1:0]      req_valid;
  logic          [    NUM_PORTS-1:0][NUM_VCS-1:0][7:0] req_addr;
  logic          [    NUM_PORTS-1:0][NUM_VCS-1:0]      ack;
  vn_entry_t     [    NUM_PORTS-1:0][NUM_VCS-1:0]      vn_table;
  vn_inv_entry_t [    NUM_PORTS-1:0][NUM_VNS-1:0]      vn_inv;
  route_entry_t  [NUM_LOG_ADDRS-1:0]                   route;
  logic          [ COMMIT_CNT_W-1:0]                   commit_cnt;
  lookup_res_t   [  NUM_LOOKUPS-1:0]                   result;

  grm_hdr u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ibuf_hdr_req_valid    (req_valid),
      .ibuf_hdr_req_addr_byte(req_addr),
      .hdr_ibuf_ack          (ack),
      .cfg_hdr_vn_table      (vn_table),
      .cfg_hdr_vn_inv        (vn_inv),
      .cfg_hdr_route         (route),
      .cfg_hdr_commit_cnt    (commit_cnt),
      .hdr_conn_result       (result)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Random tables
  // ==========================================================================
  int unsigned seed;
  int unsigned bad_parity_per_64;

  function automatic logic chance(int unsigned per_64);
    return ($urandom % 64) < per_64;
  endfunction

  task automatic fill_tables();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        vn_table[p][v].valid  = chance(56);
        vn_table[p][v].vn     = VN_W'($urandom);
        vn_table[p][v].parity = ^{vn_table[p][v].valid, vn_table[p][v].vn};
        if (chance(bad_parity_per_64)) vn_table[p][v].parity ^= 1'b1;
      end
      for (int n = 0; n < NUM_VNS; n++) begin
        vn_inv[p][n].valid  = chance(52);
        vn_inv[p][n].vc     = VC_W'($urandom);
        vn_inv[p][n].parity = ^{vn_inv[p][n].valid, vn_inv[p][n].vc};
        if (chance(bad_parity_per_64)) vn_inv[p][n].parity ^= 1'b1;
      end
    end
    for (int a = 0; a < NUM_LOG_ADDRS; a++) begin
      route[a].mode = route_mode_e'($urandom % 4);
      if (chance(4)) route[a].mode = MODE_RSVD;
      else if (route[a].mode == MODE_RSVD) route[a].mode = MODE_SINGLE;
      if (route[a].mode == MODE_SINGLE && chance(58)) begin
        route[a].ports = NUM_PORTS'(1) << ($urandom % NUM_PORTS);
      end else if (chance(60)) begin
        route[a].ports = NUM_PORTS'($urandom) & NUM_PORTS'($urandom);
      end else begin
        route[a].ports = '0;
      end
      route[a].del_mask = NUM_PORTS'($urandom);
      route[a].parity   = ^{route[a].del_mask, route[a].mode, route[a].ports};
      if (chance(bad_parity_per_64)) route[a].parity ^= 1'b1;
    end
    commit_cnt = COMMIT_CNT_W'($urandom);
  endtask

  // ==========================================================================
  // Lookup model
  // ==========================================================================
  function automatic lookup_res_t lookup_model(int p, int v, logic [7:0] addr);
    lookup_res_t                   res;
    vn_entry_t                     entry;
    route_entry_t                  rentry;
    vn_inv_entry_t                 inv;
    logic          [NUM_PORTS-1:0] wanted;
    logic                          missing;

    res            = '0;
    res.valid      = 1'b1;
    res.in_port    = PORT_W'(p);
    res.in_vc      = VC_W'(v);
    res.commit_tag = commit_cnt;
    res.err        = LKERR_NONE;
    entry          = vn_table[p][v];
    wanted         = '0;

    if (^entry != 1'b0) begin
      res.err = LKERR_PARITY;
    end else if (!entry.valid) begin
      res.err = LKERR_UNMAPPED;
    end else if (addr < NUM_PORTS) begin
      res.mode     = MODE_SINGLE;
      res.vn       = entry.vn;
      wanted[addr] = 1'b1;
      res.del_mask = wanted;
    end else if (addr < FIRST_LOG_ADDR) begin
      res.err = LKERR_BAD_PATH;
    end else begin
      rentry = route[addr];
      if (^rentry != 1'b0) begin
        res.err = LKERR_PARITY;
      end else if (rentry.ports == 0 || rentry.mode == MODE_RSVD ||
                   (rentry.mode == MODE_SINGLE && $countones(
              rentry.ports
          ) != 1)) begin
        res.err = LKERR_BAD_ROUTE;
      end else begin
        res.mode     = rentry.mode;
        res.vn       = entry.vn;
        wanted       = rentry.ports;
        res.del_mask = rentry.del_mask;
      end
    end

    if (res.err == LKERR_NONE) begin
      missing = 1'b0;
      for (int q = 0; q < NUM_PORTS; q++) begin
        if (wanted[q]) begin
          inv = vn_inv[q][entry.vn];
          if (inv.valid && (^inv == 1'b0)) begin
            res.ports[q]  = 1'b1;
            res.out_vc[q] = inv.vc;
          end else begin
            missing = 1'b1;
          end
        end
      end
      if (res.mode == MODE_GAR ? res.ports == 0 : missing) res.err = LKERR_NO_VC;
    end
    return res;
  endfunction

  function automatic logic result_matches(lookup_res_t got, lookup_res_t want);
    if (got.valid != want.valid || got.in_port != want.in_port || got.in_vc != want.in_vc ||
        got.err != want.err || got.commit_tag != want.commit_tag) begin
      return 1'b0;
    end
    if (want.err != LKERR_NONE) return 1'b1;
    if (got.mode != want.mode || got.ports != want.ports || got.del_mask != want.del_mask ||
        got.vn != want.vn) begin
      return 1'b0;
    end
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (want.ports[q] && got.out_vc[q] != want.out_vc[q]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // Stimulus and checks
  // ==========================================================================
  int unsigned pointer;
  int unsigned cycle;
  int unsigned load_per_4096;
  int unsigned num_lookups;
  int unsigned num_double;
  int unsigned num_single;
  int unsigned err_seen      [          8];
  int unsigned waited        [ NUM_IN_VCS];
  int unsigned max_wait;
  lookup_res_t expected      [NUM_LOOKUPS];
  int          num_expected;

  task automatic fail(string msg);
    $display("tb_hdr: cycle %0d: %s", cycle, msg);
    $fatal(1, "TEST FAILED");
  endtask

  task automatic drive_requests();
    for (int i = 0; i < NUM_IN_VCS; i++) begin
      int p = i / NUM_VCS;
      int v = i % NUM_VCS;
      if (ack[p][v]) req_valid[p][v] = 1'b0;
      if (!req_valid[p][v] && ($urandom % 4096) < load_per_4096) begin
        req_valid[p][v] = 1'b1;
        case ($urandom % 10)
          0, 1, 2: req_addr[p][v] = 8'($urandom % NUM_PORTS);
          3:       req_addr[p][v] = 8'(NUM_PORTS + $urandom % (FIRST_LOG_ADDR - NUM_PORTS));
          default: req_addr[p][v] = 8'(FIRST_LOG_ADDR + $urandom % (256 - FIRST_LOG_ADDR));
        endcase
      end
    end
  endtask

  task automatic check_results();
    logic [NUM_LOOKUPS-1:0] used;
    used = '0;
    for (int e = 0; e < num_expected; e++) begin
      logic found;
      found = 1'b0;
      for (int k = 0; k < NUM_LOOKUPS; k++) begin
        if (!found && !used[k] && result_matches(result[k], expected[e])) begin
          used[k] = 1'b1;
          found   = 1'b1;
        end
      end
      if (!found) begin
        fail($sformatf(
             "no result for port %0d VC %0d: want err %0d ports %h del %h mode %0d, got %p",
             expected[e].in_port,
             expected[e].in_vc,
             expected[e].err,
             expected[e].ports,
             expected[e].del_mask,
             expected[e].mode,
             result
             ));
      end
    end
    for (int k = 0; k < NUM_LOOKUPS; k++) begin
      if (!used[k] && result[k].valid) fail($sformatf("unexpected result %0d", k));
    end
  endtask

  // Contended requests are picked two at a time in round-robin order from
  // the pointer and looked up in the next cycle, if they are still there. A
  // request that is alone while no pick is held is looked up at once.
  int unsigned held_index[NUM_LOOKUPS];
  bit          held_valid[NUM_LOOKUPS];

  task automatic check_acks();
    logic        [ NUM_PORTS-1:0][NUM_VCS-1:0] want_ack;
    int unsigned                               start;
    int unsigned                               num_req;
    int unsigned                               num_picked;
    bit                                        held;
    bit                                        lone;
    bit          [NUM_IN_VCS-1:0]              held_mask;

    want_ack     = '0;
    held_mask    = '0;
    num_expected = 0;
    num_req      = $countones(req_valid);
    held         = 1'b0;
    for (int k = 0; k < NUM_LOOKUPS; k++) held |= held_valid[k];
    lone = !held && num_req == 1;

    if (lone) begin
      for (int i = 0; i < NUM_IN_VCS; i++) begin
        if (req_valid[i/NUM_VCS][i%NUM_VCS]) begin
          want_ack[i/NUM_VCS][i%NUM_VCS] = 1'b1;
          expected[0] = lookup_model(i / NUM_VCS, i % NUM_VCS, req_addr[i/NUM_VCS][i%NUM_VCS]);
          num_expected = 1;
        end
      end
    end else begin
      for (int k = 0; k < NUM_LOOKUPS; k++) begin
        int p = held_index[k] / NUM_VCS;
        int v = held_index[k] % NUM_VCS;
        if (held_valid[k] && req_valid[p][v]) begin
          want_ack[p][v]         = 1'b1;
          expected[num_expected] = lookup_model(p, v, req_addr[p][v]);
          num_expected++;
        end
      end
    end
    for (int e = 0; e < num_expected; e++) err_seen[expected[e].err]++;

    if (ack !== want_ack) begin
      fail($sformatf("acknowledge %h, want %h, requests %h", ack, want_ack, req_valid));
    end

    // Picks for the next cycle among the requests not held, a lone request
    // looked up at once included
    for (int k = 0; k < NUM_LOOKUPS; k++) begin
      if (held_valid[k]) held_mask[held_index[k]] = 1'b1;
      held_valid[k] = 1'b0;
    end
    num_picked = 0;
    start      = pointer;
    for (int step = 0; step < NUM_IN_VCS; step++) begin
      int i = (start + step) % NUM_IN_VCS;
      int p = i / NUM_VCS;
      int v = i % NUM_VCS;
      if (num_picked < NUM_LOOKUPS && req_valid[p][v] && !held_mask[i]) begin
        held_index[num_picked] = i;
        held_valid[num_picked] = 1'b1;
        num_picked++;
        pointer = (i + 1) % NUM_IN_VCS;
      end
    end

    num_lookups += num_expected;
    if (num_expected == NUM_LOOKUPS) num_double++;
    if (num_expected == 1) num_single++;
    for (int i = 0; i < NUM_IN_VCS; i++) begin
      if (req_valid[i/NUM_VCS][i%NUM_VCS] && !want_ack[i/NUM_VCS][i%NUM_VCS]) begin
        waited[i]++;
        if (waited[i] > max_wait) max_wait = waited[i];
      end else begin
        waited[i] = 0;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    bad_parity_per_64 = 3;
    load_per_4096     = 40;
    req_valid         = '0;
    req_addr          = '0;
    pointer           = 0;
    num_expected      = 0;
    num_lookups       = 0;
    num_double        = 0;
    num_single        = 0;
    max_wait          = 0;
    foreach (err_seen[e]) err_seen[e] = 0;
    foreach (waited[i]) waited[i] = 0;
    foreach (held_valid[k]) held_valid[k] = 1'b0;
    fill_tables();

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < NUM_CYCLES; cycle++) begin
      @(negedge clk);
      check_results();
      if (cycle % TABLE_PERIOD == TABLE_PERIOD - 1) begin
        bad_parity_per_64 = $urandom % 8;
        case ($urandom % 4)
          0: load_per_4096 = 4;
          1: load_per_4096 = 40;
          2: load_per_4096 = 200;
          default: load_per_4096 = 4096;
        endcase
        fill_tables();
      end
      drive_requests();
      #1;
      check_acks();
    end

    @(negedge clk);
    check_results();

    $display("tb_hdr: %0d lookups, %0d cycles with one pick, %0d with two, longest wait %0d",
             num_lookups, num_single, num_double, max_wait);
    for (int e = 0; e <= int'(LKERR_UNMAPPED); e++) begin
      $display("tb_hdr: error class %0d seen %0d times", e, err_seen[e]);
      if (err_seen[e] == 0) fail($sformatf("error class %0d never produced", e));
    end
    if (num_double == 0 || num_single == 0) fail("one-pick or two-pick cycles never seen");
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "tb_hdr: watchdog expired");
  end

endmodule
