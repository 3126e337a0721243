// ============================================================================
// tb_stat.sv : statistics counters and interrupts unit test
// ============================================================================

module tb_stat;
  import grm_pkg::*;

  // ==========================================================================
  // Sizes and limits
  // ==========================================================================
  localparam int unsigned NUM_COUNTERS = 5 * NUM_IN_VCS + 8 * NUM_PORTS;
  localparam int unsigned BCAST_BASE = 5 * NUM_IN_VCS + 6 * NUM_PORTS;
  localparam int unsigned WINDOW_WORDS = 1024;
  localparam int unsigned HISTORY = 8;
  localparam int unsigned READ_LATENCY = 4;
  localparam int unsigned READ_WAIT = 3;
  localparam int unsigned IRQ_LATENCY = 2;
  localparam int unsigned MAX_CYCLES = 400_000;
  localparam int unsigned MAX_WAIT = NUM_COUNTERS + 16;

  typedef enum int {
    TRAFFIC_QUIET,
    TRAFFIC_RANDOM,
    TRAFFIC_STORM,
    TRAFFIC_HOT
  } traffic_e;

  typedef struct {
    logic        write;
    logic [15:0] addr;
    logic [31:0] wdata;
  } request_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                          clk = 1'b0;
  logic                          rst_n = 1'b1;
  port_events_t [ NUM_PORTS-1:0] rxp_events;
  port_events_t [ NUM_PORTS-1:0] ibuf_events;
  port_events_t [ NUM_PORTS-1:0] txp_events;
  port_events_t [ NUM_PORTS-1:0] conn_events;
  logic                          error_event;
  logic                          babble_event;
  logic                          time_event;
  logic                          bc_rx_event;
  logic         [ NUM_PORTS-1:0] bc_drop_event;
  logic         [ NUM_PORTS-1:0] bc_full_event;
  logic                          req;
  logic                          write;
  logic         [APB_ADDR_W-1:0] addr;
  logic         [          31:0] wdata;
  logic                          ready;
  logic                          error;
  logic         [          31:0] rdata;
  logic                          irq;

  grm_stat u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rxp_stat_events       (rxp_events),
      .ibuf_stat_events      (ibuf_events),
      .txp_stat_events       (txp_events),
      .conn_stat_events      (conn_events),
      .cfg_stat_error_event  (error_event),
      .bcst_stat_babble_event(babble_event),
      .bcst_stat_time_event  (time_event),
      .bcst_stat_rx_event    (bc_rx_event),
      .bcst_stat_drop_event  (bc_drop_event),
      .bcst_stat_full_event  (bc_full_event),
      .cfg_stat_req          (req),
      .cfg_stat_write        (write),
      .cfg_stat_addr         (addr),
      .cfg_stat_wdata        (wdata),
      .cfg_stat_strb         (4'hF),
      .stat_cfg_ready        (ready),
      .stat_cfg_error        (error),
      .stat_cfg_rdata        (rdata),
      .stat_irq              (irq)
  );

  always #5 clk = ~clk;

  // ==========================================================================
  // Test state
  // ==========================================================================
  int unsigned                    seed;
  int unsigned                    cycle;
  int unsigned                    release_cycle;
  traffic_e                       traffic;
  int unsigned                    density;
  int unsigned                    irq_density;
  int unsigned                    hot_vc;
  logic                           random_requests;
  int unsigned                    max_gap;
  request_t                       directed             [           $];

  int unsigned                    count                [NUM_COUNTERS];
  int unsigned                    count_history        [     HISTORY] [NUM_COUNTERS];
  logic        [NUM_IRQ_BITS-1:0] status;
  logic        [NUM_IRQ_BITS-1:0] mask;
  logic        [NUM_IRQ_BITS-1:0] status_history       [     HISTORY];
  logic        [NUM_IRQ_BITS-1:0] mask_history         [     HISTORY];

  int unsigned                    counter_reads;
  int unsigned                    nonzero_reads;
  int unsigned                    zero_reads;
  int unsigned                    deepest_acc;
  int unsigned                    error_checks;
  int unsigned                    irq_reads;
  int unsigned                    irq_writes;
  int unsigned                    set_clear_collisions;
  int unsigned                    irq_high_cycles;
  int unsigned                    requests_in_reset;

  // ==========================================================================
  // Counter map
  // ==========================================================================
  function automatic int unsigned in_vc_index(int unsigned kind, int unsigned port,
                                              int unsigned vc);
    return kind * NUM_IN_VCS + NUM_VCS * port + vc;
  endfunction

  function automatic int unsigned port_index(int unsigned port, int unsigned kind);
    return 5 * NUM_IN_VCS + 6 * port + kind;
  endfunction

  function automatic logic chance(int unsigned percent);
    return ($urandom() % 100) < percent;
  endfunction

  // ==========================================================================
  // Event streams
  // ==========================================================================
  function automatic port_events_t noise();
    return port_events_t'($urandom());
  endfunction

  task automatic drive_random(int unsigned port);
    port_events_t rx_vector;
    port_events_t buf_vector;
    port_events_t tx_vector;
    port_events_t conn_vector;

    // Fields a unit does not own carry noise
    rx_vector                 = noise();
    rx_vector.rx_packet       = chance(density);
    rx_vector.rx_eep          = chance(density);
    rx_vector.err_framing     = chance(density);
    rx_vector.err_credit      = chance(density);
    rx_vector.err_inband      = chance(density / 4);
    buf_vector                = noise();
    buf_vector.err_ecc_single = chance(density / 2);
    buf_vector.err_ecc_double = chance(density / 4);
    buf_vector.err_inband     = chance(density / 4);
    tx_vector                 = noise();
    tx_vector.tx_packet       = chance(density);
    tx_vector.tx_eep          = chance(density);
    tx_vector.err_inband      = chance(density / 4);
    conn_vector               = noise();
    conn_vector.spill         = chance(density / 2);
    conn_vector.err_route     = chance(density / 4);
    conn_vector.err_inband    = chance(density / 4);
    rxp_events[port]  <= rx_vector;
    ibuf_events[port] <= buf_vector;
    txp_events[port]  <= tx_vector;
    conn_events[port] <= conn_vector;
    bc_drop_event[port] <= chance(density / 2);
    bc_full_event[port] <= chance(density / 2);
  endtask

  // One-word packets on every port and every cycle, each port walking its VCs
  task automatic drive_storm(int unsigned port);
    port_events_t rx_vector;
    port_events_t buf_vector;
    port_events_t tx_vector;
    port_events_t conn_vector;

    rx_vector                 = noise();
    rx_vector.rx_packet       = 1'b1;
    rx_vector.rx_vc           = VC_W'(cycle + port);
    rx_vector.rx_eep          = ((cycle / NUM_VCS + port) % 3) == 0;
    rx_vector.err_framing     = 1'b1;
    rx_vector.err_credit      = 1'b1;
    rx_vector.err_inband      = 1'b1;
    buf_vector                = noise();
    buf_vector.err_ecc_single = 1'b1;
    buf_vector.err_ecc_double = 1'b1;
    buf_vector.err_inband     = chance(50);
    tx_vector                 = noise();
    tx_vector.tx_packet       = 1'b1;
    tx_vector.tx_vc           = VC_W'(cycle + 3 * port);
    tx_vector.tx_eep          = ((cycle / NUM_VCS + port) % 2) == 0;
    tx_vector.err_inband      = chance(50);
    conn_vector               = noise();
    conn_vector.spill         = 1'b1;
    conn_vector.spill_vc      = VC_W'(cycle + 5 * port);
    conn_vector.err_route     = 1'b1;
    conn_vector.err_inband    = chance(50);
    rxp_events[port]  <= rx_vector;
    ibuf_events[port] <= buf_vector;
    txp_events[port]  <= tx_vector;
    conn_events[port] <= conn_vector;
    bc_drop_event[port] <= 1'b1;
    bc_full_event[port] <= ((cycle + port) % 2) == 0;
  endtask

  // Every counter of one VC per port takes an event in every cycle
  task automatic drive_hot(int unsigned port);
    port_events_t vector;

    vector          = '1;
    vector.rx_vc    = VC_W'(hot_vc);
    vector.tx_vc    = VC_W'(hot_vc);
    vector.spill_vc = VC_W'(hot_vc);
    rxp_events[port]  <= vector;
    ibuf_events[port] <= vector;
    txp_events[port]  <= vector;
    conn_events[port] <= vector;
    bc_drop_event[port] <= 1'b1;
    bc_full_event[port] <= 1'b1;
  endtask

  always @(posedge clk) begin : stimulus
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      unique case (traffic)
        TRAFFIC_RANDOM: drive_random(port);
        TRAFFIC_STORM:  drive_storm(port);
        TRAFFIC_HOT:    drive_hot(port);
        default: begin
          rxp_events[port]  <= '0;
          ibuf_events[port] <= '0;
          txp_events[port]  <= '0;
          conn_events[port] <= '0;
          bc_drop_event[port] <= 1'b0;
          bc_full_event[port] <= 1'b0;
        end
      endcase
    end
    error_event  <= chance(irq_density);
    babble_event <= chance(irq_density);
    time_event   <= chance(irq_density);
    bc_rx_event  <= chance(irq_density);
  end

  // ==========================================================================
  // Requests
  // ==========================================================================
  int unsigned wait_cycles;
  int unsigned gap;

  function automatic request_t random_request();
    request_t    request;
    int unsigned pick;

    pick          = $urandom() % 100;
    request.write = 1'b0;
    request.wdata = $urandom();
    if (pick < 60) begin
      request.addr = WIN_COUNTERS + 16'(4 * ($urandom() % NUM_COUNTERS));
    end else if (pick < 66) begin
      request.write = 1'b1;
      request.addr  = WIN_COUNTERS + 16'(4 * ($urandom() % NUM_COUNTERS));
    end else if (pick < 72) begin
      request.write = chance(50);
      request.addr  = WIN_COUNTERS +
          16'(4 * (NUM_COUNTERS + $urandom() % (WINDOW_WORDS - NUM_COUNTERS)));
    end else if (pick < 80) begin
      request.addr = REG_IRQ_STATUS;
    end else if (pick < 88) begin
      request.write = 1'b1;
      request.addr  = REG_IRQ_STATUS;
      if (chance(50)) request.wdata = 32'(1) << ($urandom() % NUM_IRQ_BITS);
    end else if (pick < 92) begin
      request.addr = REG_IRQ_MASK;
    end else if (pick < 96) begin
      request.write = 1'b1;
      request.addr  = REG_IRQ_MASK;
    end else begin
      request.write = chance(50);
      request.addr  = chance(50) ? REG_MCAST_WAIT : 16'h3000 + 16'($urandom() % 4096);
    end

    // Byte lanes below the word address are ignored
    request.addr[1:0] = 2'($urandom());
    return request;
  endfunction

  task automatic issue(input request_t request);
    req   <= 1'b1;
    write <= request.write;
    addr  <= request.addr;
    wdata <= request.wdata;
  endtask

  task automatic next_request();
    if (directed.size() != 0) begin
      issue(directed.pop_front());
    end else if (random_requests) begin
      issue(random_request());
    end else begin
      req <= 1'b0;
    end
  endtask

  always @(posedge clk) begin : requester
    if (!rst_n) begin
      req         <= 1'b0;
      wait_cycles <= 0;
      gap         <= 0;
      if (req) requests_in_reset++;
    end else if (req) begin
      if (ready) begin
        wait_cycles <= 0;
        if (max_gap == 0 || chance(30)) begin
          next_request();
        end else begin
          req <= 1'b0;
          gap <= $urandom() % (max_gap + 1);
        end
      end else begin
        wait_cycles <= wait_cycles + 1;
        if (wait_cycles > MAX_WAIT) $fatal(1, "request to %h not answered", addr);
      end
    end else if (gap != 0) begin
      gap <= gap - 1;
    end else begin
      next_request();
    end
  end

  // ==========================================================================
  // Reference model and checks
  // ==========================================================================
  function automatic int unsigned past(int unsigned cycles_back);
    return (cycle + HISTORY - cycles_back) % HISTORY;
  endfunction

  task automatic count_events();
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (rxp_events[port].rx_packet) count[in_vc_index(0, port, rxp_events[port].rx_vc)]++;
      if (rxp_events[port].rx_eep) count[in_vc_index(1, port, rxp_events[port].rx_vc)]++;
      if (txp_events[port].tx_packet) count[in_vc_index(2, port, txp_events[port].tx_vc)]++;
      if (txp_events[port].tx_eep) count[in_vc_index(3, port, txp_events[port].tx_vc)]++;
      if (conn_events[port].spill) count[in_vc_index(4, port, conn_events[port].spill_vc)]++;
      if (rxp_events[port].err_framing) count[port_index(port, 0)]++;
      if (rxp_events[port].err_credit) count[port_index(port, 1)]++;
      if (ibuf_events[port].err_ecc_single) count[port_index(port, 2)]++;
      if (ibuf_events[port].err_ecc_double) count[port_index(port, 3)]++;
      if (conn_events[port].err_route) count[port_index(port, 4)]++;
      if (rxp_events[port].err_inband || ibuf_events[port].err_inband ||
          txp_events[port].err_inband || conn_events[port].err_inband) begin
        count[port_index(port, 5)]++;
      end
      if (bc_drop_event[port]) count[BCAST_BASE+2*port]++;
      if (bc_full_event[port]) count[BCAST_BASE+2*port+1]++;
    end
  endtask

  function automatic logic [NUM_IRQ_BITS-1:0] irq_events();
    logic [NUM_IRQ_BITS-1:0] set;

    set             = '0;
    set[IRQ_ERROR]  = error_event;
    set[IRQ_BABBLE] = babble_event;
    set[IRQ_TIME]   = time_event;
    set[IRQ_BC_RX]  = bc_rx_event;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (ibuf_events[port].err_ecc_single || ibuf_events[port].err_ecc_double) set[IRQ_ECC] = 1;
      if (conn_events[port].err_route) set[IRQ_ROUTE] = 1;
      if (conn_events[port].spill) set[IRQ_SPILL] = 1;
    end
    return set;
  endfunction

  task automatic check_response();
    int unsigned word;
    int unsigned index;
    logic        in_window;
    logic        expect_error;

    word         = 32'(addr[APB_ADDR_W-1:2]);
    index        = 32'(addr[11:2]);
    in_window    = addr[15:12] == WIN_COUNTERS[15:12];
    expect_error = 1'b1;
    if (in_window && index < NUM_COUNTERS) begin
      expect_error = write;
    end else if (word == 32'(REG_IRQ_STATUS >> 2) || word == 32'(REG_IRQ_MASK >> 2)) begin
      expect_error = 1'b0;
    end

    if (error !== expect_error) begin
      $fatal(1, "cycle %0d: %s of %h gave error %b", cycle, write ? "write" : "read", addr, error);
    end
    if (expect_error) begin
      error_checks++;
    end else if (in_window) begin
      if (rdata !== count_history[past(READ_LATENCY)][index]) begin
        $fatal(1, "cycle %0d: counter %0d read %0d, expected %0d", cycle, index, rdata,
               count_history[past(READ_LATENCY)][index]);
      end
      if (cycle - release_cycle > NUM_COUNTERS + 8 && wait_cycles != READ_WAIT) begin
        $fatal(1, "cycle %0d: counter read took %0d cycles", cycle, wait_cycles + 1);
      end
      counter_reads++;
      if (rdata != 0) nonzero_reads++;
      else zero_reads++;
    end else if (write) begin
      irq_writes++;
    end else begin
      if (rdata !== 32'(word == 32'(REG_IRQ_STATUS >> 2) ? status_history[past(
              IRQ_LATENCY
          )] : mask_history[past(
              IRQ_LATENCY
          )])) begin
        $fatal(1, "cycle %0d: read of %h gave %h", cycle, addr, rdata);
      end
      irq_reads++;
    end
  endtask

  always @(posedge clk) begin : model
    logic [NUM_IRQ_BITS-1:0] set;
    logic [NUM_IRQ_BITS-1:0] clear;

    cycle++;
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);

    if (!rst_n) begin
      count          = '{default: 0};
      status         = '0;
      mask           = '0;
      status_history = '{default: '0};
      mask_history   = '{default: '0};
      if (irq !== 1'b0) $fatal(1, "cycle %0d: irq high in reset", cycle);
      if (ready !== 1'b0) $fatal(1, "cycle %0d: ready high in reset", cycle);
      release_cycle = cycle;
    end else begin
      if (irq !== |(status_history[past(IRQ_LATENCY)] & mask_history[past(IRQ_LATENCY)])) begin
        $fatal(1, "cycle %0d: irq %b, status %b mask %b", cycle, irq, status_history[past(
               IRQ_LATENCY)], mask_history[past(IRQ_LATENCY)]);
      end
      if (irq) irq_high_cycles++;

      if (req && ready) check_response();
      if (ready && !req) $fatal(1, "cycle %0d: ready without a request", cycle);

      count_events();
      set   = irq_events();
      clear = '0;
      if (req && ready && write && addr[15:2] == REG_IRQ_STATUS[15:2]) begin
        clear = wdata[NUM_IRQ_BITS-1:0];
        if ((clear & set) != 0) set_clear_collisions++;
      end
      status = (status & ~clear) | set;
      if (req && ready && write && addr[15:2] == REG_IRQ_MASK[15:2]) begin
        mask = wdata[NUM_IRQ_BITS-1:0];
      end
    end

    count_history[cycle%HISTORY]  = count;
    status_history[cycle%HISTORY] = status;
    mask_history[cycle%HISTORY]   = mask;
  end

  // Accumulator depth, reported only
  always @(posedge clk) begin : depth
    for (int unsigned index = 0; index < NUM_COUNTERS; index++) begin
      if (32'(u_dut.acc_q[index]) > deepest_acc) deepest_acc = 32'(u_dut.acc_q[index]);
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  task automatic run(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_idle();
    int unsigned limit;

    limit = 0;
    while (directed.size() != 0 || req || gap != 0) begin
      @(posedge clk);
      limit++;
      if (limit > 100_000) $fatal(1, "requests never drained");
    end
  endtask

  // Asserted in the middle of a cycle with a request waiting
  task automatic reset_pulse(int unsigned cycles);
    do @(posedge clk); while (!req);
    #3 rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  task automatic read_every_counter();
    request_t request;

    for (int unsigned index = 0; index < NUM_COUNTERS; index++) begin
      request.write = 1'b0;
      request.addr  = WIN_COUNTERS + 16'(4 * index);
      request.wdata = '0;
      directed.push_back(request);
    end
  endtask

  // Push a counter close to the wrap while it is quiet and its flush is far off
  task automatic preload_near_wrap(int unsigned index);
    int unsigned target;

    target = (index + NUM_COUNTERS / 2) % NUM_COUNTERS;
    do @(negedge clk); while (32'(u_dut.sweep_index_q) != target);
    for (int unsigned bit_index = 4; bit_index < 32; bit_index++) begin
      if (!count[index][bit_index]) begin
        u_dut.u_ram.flip_bit(index, bit_index);
        count[index][bit_index] = 1'b1;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    #1 rst_n = 1'b0;
    $display("tb_stat: seed %0d, %0d counters", seed, NUM_COUNTERS);

    traffic         = TRAFFIC_QUIET;
    density         = 0;
    irq_density     = 0;
    hot_vc          = 0;
    random_requests = 1'b0;
    max_gap         = 4;
    req             = 1'b0;
    write           = 1'b0;
    addr            = '0;
    wdata           = '0;
    rxp_events      = '0;
    ibuf_events     = '0;
    txp_events      = '0;
    conn_events     = '0;
    error_event     = 1'b0;
    babble_event    = 1'b0;
    time_event      = 1'b0;
    bc_rx_event     = 1'b0;
    bc_drop_event   = '0;
    bc_full_event   = '0;

    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    // Reads right after reset wait for the clearing sweep
    traffic = TRAFFIC_RANDOM;
    density = 10;
    directed.push_back('{write: 1'b0, addr: WIN_COUNTERS, wdata: '0});
    directed.push_back('{write: 1'b0, addr: REG_IRQ_STATUS, wdata: '0});
    directed.push_back('{write: 1'b0, addr: WIN_COUNTERS + 16'(4 * (NUM_COUNTERS - 1)), wdata: '0
                       });
    wait_idle();

    // Sparse and dense random traffic
    random_requests = 1'b1;
    irq_density     = 2;
    max_gap         = 12;
    run(20_000);
    density = 60;
    max_gap = 3;
    run(10_000);

    // One-word packet storm, back-to-back reads
    traffic     = TRAFFIC_STORM;
    irq_density = 20;
    max_gap     = 0;
    run(25_000);

    // Deepest accumulators: every counter of one VC per cycle, reads at full rate
    traffic = TRAFFIC_HOT;
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      hot_vc = vc;
      run(2_000);
    end

    // Interrupt set, mask and clear
    traffic     = TRAFFIC_RANDOM;
    density     = 3;
    irq_density = 8;
    max_gap     = 2;
    run(15_000);

    // Reset in mid-traffic, twice, then recovery
    traffic = TRAFFIC_STORM;
    max_gap = 1;
    run(1_000 + $urandom() % 500);
    reset_pulse(2 + $urandom() % 4);
    run(3_000);
    run($urandom() % 300);
    reset_pulse(1);
    traffic = TRAFFIC_QUIET;
    run(NUM_COUNTERS + 1_000);
    traffic = TRAFFIC_STORM;
    run(4_000);

    // Wrap of a few counters
    random_requests = 1'b0;
    wait_idle();
    traffic = TRAFFIC_QUIET;
    run(2 * NUM_COUNTERS);
    preload_near_wrap(in_vc_index(0, 1, 2));
    preload_near_wrap(port_index(NUM_PORTS - 1, 5));
    preload_near_wrap(port_index(3, 0));
    traffic = TRAFFIC_STORM;
    random_requests = 1'b1;
    run(3_000);

    // Every counter after the traffic stops
    random_requests = 1'b0;
    wait_idle();
    traffic     = TRAFFIC_QUIET;
    irq_density = 0;
    run(2 * NUM_COUNTERS);
    read_every_counter();
    wait_idle();
    run(10);

    $display("tb_stat: %0d counter reads (%0d zero), %0d rejections, %0d IRQ reads,",
             counter_reads, zero_reads, error_checks, irq_reads);
    $display("tb_stat: %0d IRQ writes, %0d set-clear collisions, irq high %0d cycles", irq_writes,
             set_clear_collisions, irq_high_cycles);
    $display("tb_stat: deepest accumulator %0d events", deepest_acc);
    if (counter_reads < 2000 || nonzero_reads < 1000 || zero_reads < 20 || error_checks < 100 ||
        irq_reads < 100 || irq_writes < 100 || set_clear_collisions < 5 ||
        irq_high_cycles < 100 || requests_in_reset == 0) begin
      $fatal(1, "coverage too low");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
