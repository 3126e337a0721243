// ============================================================================
// tb_tmo.sv : stall timer unit test against a behavioural model
// ============================================================================

module tb_tmo;
  import grm_pkg::*;
  import grm_sched_pkg::*;

  localparam int unsigned RANDOM_CYCLES = 300_000;
  localparam int unsigned NUM_KINDS = 2;
  localparam int unsigned KIND_SRC = 0;
  localparam int unsigned KIND_SINK = 1;
  localparam int unsigned MAX_TEST_LIMIT = 40;
  localparam int unsigned SATURATE_CYCLES = (1 << TIMEOUT_W) + 20;

  // Odds, one in N per cycle
  localparam int unsigned ODDS_COMMIT = 400;
  localparam int unsigned ODDS_STORM = 3_000;
  localparam int unsigned ODDS_RESET = 60_000;
  localparam int unsigned ODDS_FLUSH = 5_000;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                                  clk;
  // rst_n starts high, so that the first reset is a falling edge that the
  // asynchronous resets of the unit see
  logic                                  rst_n = 1'b1;
  timeout_entry_t [NUM_PORTS-1:0]        cfg_tmo_timeout;
  logic           [NUM_PORTS-1:0][NUM_VCS-1:0] xsch_tmo_src_run;
  logic           [NUM_PORTS-1:0][NUM_VCS-1:0] xsch_tmo_sink_run;
  logic           [NUM_PORTS-1:0][NUM_VCS-1:0] xsch_tmo_sink_second;
  logic           [NUM_PORTS-1:0]        ibuf_tmo_flush;
  sink_close_t    [NUM_PORTS-1:0]        tmo_xsch_close;
  sink_close_t    [NUM_PORTS-1:0]        tmo_conn_close;
  src_abort_t     [NUM_PORTS-1:0]        tmo_xsch_abort;
  src_abort_t     [NUM_PORTS-1:0]        tmo_conn_abort;

  grm_tmo u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_tmo_timeout     (cfg_tmo_timeout),
      .xsch_tmo_src_run    (xsch_tmo_src_run),
      .xsch_tmo_sink_run   (xsch_tmo_sink_run),
      .xsch_tmo_sink_second(xsch_tmo_sink_second),
      .ibuf_tmo_flush      (ibuf_tmo_flush),
      .tmo_xsch_close      (tmo_xsch_close),
      .tmo_conn_close      (tmo_conn_close),
      .tmo_xsch_abort      (tmo_xsch_abort),
      .tmo_conn_abort      (tmo_conn_abort)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Model
  // ==========================================================================
  // A timer counts the consecutive cycles in which it runs, this one
  // included, and expires once in a run when that count reaches its live
  // limit. Its expiry must leave the port within NUM_VCS cycles unless the
  // run ends first, and nothing leaves that has not expired. A sink close
  // tells whether its output VC owed a second word in the cycle it left,
  // and such a close starts the timer again from the cycle after it.
  int unsigned limit      [NUM_KINDS][NUM_PORTS];
  bit          run        [NUM_KINDS][NUM_PORTS][NUM_VCS];
  bit          second     [NUM_PORTS][NUM_VCS];
  bit          restart    [NUM_PORTS][NUM_VCS];
  longint      count      [NUM_KINDS][NUM_PORTS][NUM_VCS];
  bit          fired      [NUM_KINDS][NUM_PORTS][NUM_VCS];
  bit          pending    [NUM_KINDS][NUM_PORTS][NUM_VCS];
  longint      expired_at [NUM_KINDS][NUM_PORTS][NUM_VCS];

  // A flushed port aborts every VC in turn, and the flush serves the
  // source expiries of the port
  int unsigned flush_left [NUM_PORTS];
  int unsigned flush_turn [NUM_PORTS];
  bit          flush_out  [NUM_PORTS];
  int unsigned flush_vc   [NUM_PORTS];

  // Stimulus state per timer
  int          stretch    [NUM_KINDS][NUM_PORTS][NUM_VCS];
  bit          random_on;

  longint      cycle;
  int unsigned count_expired;
  int unsigned count_served;
  int unsigned count_dropped;
  int unsigned count_storms;
  int unsigned count_commits;
  int unsigned count_resets;
  int unsigned count_flushes;
  int unsigned count_flush_served;
  int unsigned count_second;
  int unsigned latency_hist   [NUM_VCS+1];

  task automatic fail(input string message);
    $fatal(1, "cycle %0d: %s", cycle, message);
  endtask

  function automatic string kind_name(input int unsigned kind);
    return kind == KIND_SRC ? "source" : "sink";
  endfunction

  task automatic model_clear();
    for (int unsigned kind = 0; kind < NUM_KINDS; kind++) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        for (int unsigned v = 0; v < NUM_VCS; v++) begin
          if (pending[kind][p][v]) count_dropped++;
          count[kind][p][v]   = 0;
          fired[kind][p][v]   = 1'b0;
          pending[kind][p][v] = 1'b0;
        end
      end
    end
  endtask

  // One output of one port in this cycle
  task automatic check_output(input int unsigned kind, input int unsigned p, input logic valid,
                              input int unsigned v);
    longint latency;
    if (!valid) return;
    if (!pending[kind][p][v]) begin
      fail($sformatf("%s timer of port %0d VC %0d fired without a pending expiry", kind_name(
           kind), p, v));
    end
    pending[kind][p][v] = 1'b0;
    latency = cycle - expired_at[kind][p][v];
    if (latency < 1 || latency > NUM_VCS) fail($sformatf("latency %0d", latency));
    latency_hist[latency]++;
    count_served++;
  endtask

  // The matcher drops an owed second word at its close, and the output VC's
  // owner may go on waiting
  task automatic check_second(input int unsigned p);
    int unsigned v;
    if (!tmo_xsch_close[p].valid) return;
    v = tmo_xsch_close[p].out_vc;
    if (tmo_xsch_close[p].second != xsch_tmo_sink_second[p][v]) begin
      fail($sformatf("port %0d: close of VC %0d marked second %0d, expected %0d", p, v,
                     tmo_xsch_close[p].second, xsch_tmo_sink_second[p][v]));
    end
    if (tmo_xsch_close[p].second) begin
      restart[p][v] = 1'b1;
      second[p][v]  = 1'b0;
      count_second++;
    end
  endtask

  task automatic check_outputs();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (tmo_conn_close[p] !== tmo_xsch_close[p]) fail("the two close outputs differ");
      if (tmo_conn_abort[p] !== tmo_xsch_abort[p]) fail("the two abort outputs differ");
      if ($isunknown({tmo_xsch_close[p], tmo_xsch_abort[p]})) fail("unknown output");
      check_output(KIND_SINK, p, tmo_xsch_close[p].valid, tmo_xsch_close[p].out_vc);
      check_second(p);
      if (flush_out[p]) begin
        if (!tmo_xsch_abort[p].valid || int'(tmo_xsch_abort[p].vc) != flush_vc[p]) begin
          fail($sformatf("port %0d: flush abort %p, expected VC %0d", p, tmo_xsch_abort[p],
                         flush_vc[p]));
        end
      end else begin
        check_output(KIND_SRC, p, tmo_xsch_abort[p].valid, tmo_xsch_abort[p].vc);
      end
    end
    for (int unsigned kind = 0; kind < NUM_KINDS; kind++) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        for (int unsigned v = 0; v < NUM_VCS; v++) begin
          if (pending[kind][p][v] && cycle - expired_at[kind][p][v] >= NUM_VCS) begin
            fail($sformatf("%s timer of port %0d VC %0d not served within %0d cycles",
                           kind_name(kind), p, v, NUM_VCS));
          end
        end
      end
    end
  endtask

  // The inputs driven for this cycle advance the model
  task automatic model_cycle();
    for (int unsigned kind = 0; kind < NUM_KINDS; kind++) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        for (int unsigned v = 0; v < NUM_VCS; v++) begin
          if (run[kind][p][v] && !(kind == KIND_SINK && restart[p][v])) begin
            count[kind][p][v]++;
            if (!fired[kind][p][v] && limit[kind][p] != 0 && count[kind][p][v] >= limit[kind][p])
            begin
              fired[kind][p][v]      = 1'b1;
              pending[kind][p][v]    = 1'b1;
              expired_at[kind][p][v] = cycle;
              count_expired++;
            end
          end else begin
            if (pending[kind][p][v]) count_dropped++;
            count[kind][p][v]   = 0;
            fired[kind][p][v]   = 1'b0;
            pending[kind][p][v] = 1'b0;
          end
        end
      end
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned v = 0; v < NUM_VCS; v++) restart[p][v] = 1'b0;
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      flush_out[p] = flush_left[p] > 0;
      flush_vc[p]  = flush_turn[p] % NUM_VCS;
      if (flush_left[p] > 0) begin
        for (int unsigned v = 0; v < NUM_VCS; v++) begin
          if (pending[KIND_SRC][p][v]) begin
            pending[KIND_SRC][p][v] = 1'b0;
            count_flush_served++;
          end
        end
        flush_turn[p]++;
        flush_left[p]--;
      end else begin
        flush_turn[p] = 0;
      end
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  function automatic int unsigned random_limit();
    int unsigned pick;
    pick = $urandom_range(9);
    if (pick == 0) return 0;
    if (pick == 1) return $urandom_range(3, 1);
    return $urandom_range(MAX_TEST_LIMIT, 4);
  endfunction

  // Run stretches straddle the limit, so some expire and some end first.
  // After an expiry the run stays high a while, as it does until the
  // matcher has acted on the close.
  task automatic random_runs();
    int unsigned span;
    for (int unsigned kind = 0; kind < NUM_KINDS; kind++) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        span = limit[kind][p] == 0 ? MAX_TEST_LIMIT : limit[kind][p];
        for (int unsigned v = 0; v < NUM_VCS; v++) begin
          if (stretch[kind][p][v] > 0) begin
            stretch[kind][p][v]--;
          end else if (run[kind][p][v]) begin
            run[kind][p][v]     = 1'b0;
            stretch[kind][p][v] = $urandom_range(3) == 0 ? 0 : $urandom_range(6);
            if (kind == KIND_SINK) second[p][v] = 1'b0;
          end else begin
            run[kind][p][v]     = 1'b1;
            stretch[kind][p][v] = $urandom_range(span + 12, span > 3 ? span - 3 : 0);
            if ($urandom_range(7) == 0) stretch[kind][p][v] = $urandom_range(4 * span);

            // A third of the sink runs are for an owed second word, and the
            // run may go on for the owner once the close has dropped it
            if (kind == KIND_SINK) second[p][v] = $urandom_range(2) == 0;
          end
        end
      end
    end
  endtask

  // Every timer of one kind on one port starts in the same cycle with the
  // same limit, so all of them expire together
  task automatic storm();
    int unsigned kind;
    int unsigned p;
    kind = $urandom_range(NUM_KINDS - 1);
    p    = $urandom_range(NUM_PORTS - 1);
    limit[kind][p] = $urandom_range(MAX_TEST_LIMIT, 1);
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      run[kind][p][v]     = 1'b0;
      stretch[kind][p][v] = 0;
    end
    drive();
    model_cycle();
    @(negedge clk);
    cycle++;
    check_outputs();
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      run[kind][p][v]     = 1'b1;
      stretch[kind][p][v] = limit[kind][p] + NUM_VCS + $urandom_range(20);
    end
    count_storms++;
  endtask

  task automatic drive();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      ibuf_tmo_flush[p]             = flush_left[p] > 0;
      cfg_tmo_timeout[p].src_stall  = TIMEOUT_W'(limit[KIND_SRC][p]);
      cfg_tmo_timeout[p].sink_stall = TIMEOUT_W'(limit[KIND_SINK][p]);
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        xsch_tmo_src_run[p][v]  = run[KIND_SRC][p][v];
        xsch_tmo_sink_run[p][v] = run[KIND_SINK][p][v];
        xsch_tmo_sink_second[p][v] = second[p][v];
      end
    end
  endtask

  // One cycle: check this cycle's outputs, drive its inputs, advance
  task automatic step();
    check_outputs();
    if (random_on) begin
      if ($urandom_range(ODDS_COMMIT - 1) == 0) begin
        limit[$urandom_range(NUM_KINDS-1)][$urandom_range(NUM_PORTS-1)] = random_limit();
        count_commits++;
      end
      random_runs();
      if ($urandom_range(ODDS_STORM - 1) == 0) storm();
      if ($urandom_range(ODDS_FLUSH - 1) == 0) begin
        int unsigned p;
        p = $urandom_range(NUM_PORTS - 1);
        if (flush_left[p] == 0) begin
          flush_left[p] = $urandom_range(24, 1);
          count_flushes++;
        end
      end
    end
    drive();
    model_cycle();
    @(negedge clk);
    cycle++;
  endtask

  task automatic all_idle();
    for (int unsigned kind = 0; kind < NUM_KINDS; kind++) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        for (int unsigned v = 0; v < NUM_VCS; v++) begin
          run[kind][p][v]     = 1'b0;
          stretch[kind][p][v] = 0;
        end
      end
    end
  endtask

  // The run conditions keep their values through reset, so timers may run
  // from the first cycle after it
  task automatic reset_pulse();
    rst_n = 1'b0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      flush_left[p] = 0;
      flush_turn[p] = 0;
      flush_out[p]  = 1'b0;
    end
    drive();
    model_clear();
    repeat (3) begin
      @(negedge clk);
      cycle++;
      if (tmo_xsch_close != '0 || tmo_xsch_abort != '0) fail("output active in reset");
    end
    rst_n = 1'b1;
    count_resets++;
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================
  // A limit of one expires in the first run cycle, a run that falls one
  // cycle short never expires, and a timer that stays high fires once.
  task automatic directed_edges();
    int unsigned served_before;
    all_idle();
    limit[KIND_SINK][4] = 1;
    limit[KIND_SRC][4]  = 7;
    run[KIND_SINK][4][3] = 1'b1;
    run[KIND_SRC][4][6]  = 1'b1;
    served_before = count_served;
    repeat (6) step();
    run[KIND_SRC][4][6] = 1'b0;
    repeat (2) step();
    run[KIND_SRC][4][6] = 1'b1;
    repeat (300) step();
    if (count_served - served_before != 2) fail("edge cases: expected exactly two expiries");
    all_idle();
    repeat (NUM_VCS + 2) step();
  endtask

  // A disabled timer keeps counting without wrapping, so a limit set while
  // it runs past two to the twentieth cycles expires at once
  task automatic directed_saturation();
    int unsigned served_before;
    all_idle();
    limit[KIND_SRC][7]  = 0;
    limit[KIND_SINK][7] = 0;
    run[KIND_SRC][7][0]  = 1'b1;
    run[KIND_SINK][7][5] = 1'b1;
    served_before = count_served;
    repeat (SATURATE_CYCLES) step();
    if (count_served != served_before) fail("saturation: a disabled timer fired");
    limit[KIND_SRC][7]  = (1 << TIMEOUT_W) - 1;
    limit[KIND_SINK][7] = 3;
    step();
    repeat (NUM_VCS + 1) step();
    if (count_served - served_before != 2) fail("saturation: timers did not expire at once");
    all_idle();
    repeat (NUM_VCS + 2) step();
  endtask

  // A close of an owed second word leaves the output VC to an owner that
  // goes on waiting. The timer starts again and closes the owner's word one
  // limit later, after which it stays quiet for the rest of the run.
  task automatic directed_second();
    int unsigned served_before;
    int unsigned second_before;
    all_idle();
    limit[KIND_SINK][2]  = 5;
    run[KIND_SINK][2][4] = 1'b1;
    second[2][4]         = 1'b1;
    served_before = count_served;
    second_before = count_second;
    repeat (200) step();
    if (count_served - served_before != 2 || count_second - second_before != 1) begin
      fail($sformatf("second word: %0d closes, %0d of them second, expected 2 and 1",
                     count_served - served_before, count_second - second_before));
    end
    all_idle();
    repeat (NUM_VCS + 2) step();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    cycle = 0;
    random_on = 1'b0;
    count_expired = 0;
    count_served = 0;
    count_dropped = 0;
    count_storms = 0;
    count_commits = 0;
    count_resets = 0;
    count_flushes = 0;
    count_flush_served = 0;
    count_second = 0;
    latency_hist = '{default: 0};
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      flush_left[p] = 0;
      flush_turn[p] = 0;
      flush_out[p]  = 1'b0;
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      limit[KIND_SRC][p]  = random_limit();
      limit[KIND_SINK][p] = random_limit();
    end
    all_idle();
    model_clear();
    drive();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (tmo_xsch_close != '0 || tmo_xsch_abort != '0) fail("output active in reset");
    rst_n = 1'b1;

    directed_edges();
    directed_saturation();
    directed_second();

    random_on = 1'b1;
    while (cycle < SATURATE_CYCLES + RANDOM_CYCLES) begin
      step();
      if ($urandom_range(ODDS_RESET - 1) == 0) reset_pulse();
    end
    random_on = 1'b0;
    all_idle();
    repeat (NUM_VCS + 2) step();

    $display("tb_tmo: %0d expiries, %0d served, %0d dropped as the run ended", count_expired,
             count_served, count_dropped);
    $display("tb_tmo: %0d storms, %0d limit changes, %0d resets, seed %0d", count_storms,
             count_commits, count_resets, seed);
    $display("tb_tmo: %0d flushes, %0d source expiries served by a flush", count_flushes,
             count_flush_served);
    $display("tb_tmo: %0d closes of an owed second word", count_second);
    for (int unsigned latency = 1; latency <= NUM_VCS; latency++) begin
      $display("tb_tmo: latency %0d cycles: %0d", latency, latency_hist[latency]);
    end
    if (count_served + count_dropped + count_flush_served != count_expired)
      fail("expiries unaccounted for");
    if (count_storms == 0 || count_dropped == 0 || count_commits == 0 || count_resets == 0 ||
        latency_hist[NUM_VCS] == 0 || count_flushes == 0 || count_flush_served == 0 ||
        count_second == 0) begin
      fail("a case was never exercised");
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #((SATURATE_CYCLES + RANDOM_CYCLES + 100_000) * 10);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
