// ============================================================================
// test_perf.svh : throughput, isolation and packet-size figures
// ============================================================================

// Included in grm_tb_top.

// ============================================================================
// Helpers
// ============================================================================
localparam int unsigned PERF_LA       = 40;
localparam int unsigned LINK_PORTS    = 8;
localparam real         SLOTS_PER_CYC = real'(PACE_PER_CYCLE) / real'(PACE_PER_SLOT);

bit perf_feeding = 1'b0;

function automatic int unsigned line_slots(input int unsigned nbytes);
  return (nbytes + 4) / 4;
endfunction

// Logical address PERF_LA + q reaches port q without deletion
task automatic perf_routes();
  for (int q = 1; q < NUM_PORTS; q++) cfg_route(PERF_LA + q, 1 << q, MODE_SINGLE, 0);
  cfg_commit();
endtask

function automatic int unsigned random_size();
  return 16 + $urandom_range(2048 - 16);
endfunction

// Keeps every VC of every link port's codec holding packets of random size
// to random link ports, so that a port only idles when all eight VCs wait
task automatic feed_uniform();
  while (perf_feeding) begin
    for (int p = 1; p <= LINK_PORTS; p++)
      for (int v = 0; v < NUM_VCS; v++)
        while (port_ctl(p).queue[v].size() < 2)
          send(p, v, new_packet(PERF_LA + 1 + $urandom_range(LINK_PORTS - 1), random_size()));
    repeat (50) @(posedge clk);
  end
endtask

// ============================================================================
// throughput
// ============================================================================
// An input held back by credits offers less than line rate, so the offered
// load of an output scales what each input sent it by that input's shortfall.
task automatic test_throughput();
  int unsigned warmup = 10000;
  int unsigned window = 200000;
  longint slots_start[NUM_PORTS], to_start[NUM_PORTS][NUM_PORTS], received_start[NUM_PORTS];
  real accepted[NUM_PORTS];
  real offered, delivered, ratio, worst;
  int worst_port;

  void'($value$plusargs("window=%d", window));
  perf_routes();
  set_pacing(1'b1);

  perf_feeding = 1'b1;
  fork
    feed_uniform();
  join_none
  repeat (warmup) @(posedge clk);

  for (int p = 1; p <= LINK_PORTS; p++) begin
    slots_start[p] = port_ctl(p).slots_sent;
    received_start[p] = port_ctl(p).words_received;
    for (int q = 1; q <= LINK_PORTS; q++) to_start[p][q] = port_ctl(p).words_to_address[PERF_LA + q];
  end
  dut.u_perf_mon.start();
  repeat (window) @(posedge clk);
  dut.u_perf_mon.stop();
  dut.u_perf_mon.report("throughput", 1, LINK_PORTS, 1'b1, 1'b0);

  for (int p = 1; p <= LINK_PORTS; p++) begin
    accepted[p] = real'(port_ctl(p).slots_sent - slots_start[p]) / (real'(window) * SLOTS_PER_CYC);
    $display("THROUGHPUT input %0d: %0.2f %% of line rate accepted", p, 100.0 * accepted[p]);
  end

  worst = 2.0;
  worst_port = 0;
  for (int q = 1; q <= LINK_PORTS; q++) begin
    offered = 0.0;
    for (int p = 1; p <= LINK_PORTS; p++)
      if (accepted[p] > 0.0)
        offered += real'(port_ctl(p).words_to_address[PERF_LA + q] - to_start[p][q]) / accepted[p];
    delivered = real'(port_ctl(q).words_received - received_start[q]);
    ratio = offered > 0.0 ? delivered / offered : 0.0;
    $display("THROUGHPUT output %0d: offered %0.0f words, delivered %0.0f words, %0.2f %%", q,
             offered, delivered, 100.0 * ratio);
    if (ratio < worst) begin
      worst = ratio;
      worst_port = q;
    end
  end
  $display("THROUGHPUT worst output %0d: %0.2f %% of offered load over %0d cycles (target 99 %%)",
           worst_port, 100.0 * worst, window);

  perf_feeding = 1'b0;
  expect_quiet("throughput", 400000);
  if (model_count(COUNT_CREDIT) != 0 || model_count(COUNT_SPILLED) != 0)
    sb.error($sformatf("throughput: %0d credit errors and %0d spilled packets",
                       model_count(COUNT_CREDIT), model_count(COUNT_SPILLED)));
  if (worst < 0.99)
    sb.error($sformatf("output %0d delivers %0.2f %% of its offered load, below 99 %%", worst_port,
                       100.0 * worst));
endtask

// ============================================================================
// isolation
// ============================================================================
// Each input VC is offered a fixed share of line rate on a schedule of its
// own, so a stalled VC neither frees nor takes slots of the others. Both
// phases replay the same packets from the same seed.
task automatic isolation_phase(input int unsigned seed, input bit stall, input real load,
                               input int unsigned warmup, input int unsigned window,
                               output longint vn_words[NUM_VCS]);
  real next_at[NUM_PORTS][NUM_VCS];
  longint on_vc_start[NUM_PORTS][NUM_VCS];
  real per_vc;

  process::self().srandom(seed);
  per_vc = load * SLOTS_PER_CYC / real'(NUM_VCS);
  for (int p = 1; p <= LINK_PORTS; p++)
    for (int v = 0; v < NUM_VCS; v++) next_at[p][v] = real'($urandom_range(2000));

  // VN v is carried by VC v on every port
  if (stall) port_ctl(1).starve[0] = 1'b1;

  for (int unsigned c = 0; c < warmup + window; c++) begin
    @(posedge clk);
    if (c == warmup) begin
      for (int q = 1; q <= LINK_PORTS; q++)
        for (int v = 0; v < NUM_VCS; v++) on_vc_start[q][v] = port_ctl(q).words_on_vc[v];
      dut.u_perf_mon.start();
    end
    for (int p = 1; p <= LINK_PORTS; p++)
      for (int v = 0; v < NUM_VCS; v++)
        while (next_at[p][v] <= real'(c)) begin
          int unsigned nbytes;
          nbytes = random_size();
          send(p, v, new_packet(PERF_LA + 1 + $urandom_range(LINK_PORTS - 1), nbytes));
          next_at[p][v] += real'(line_slots(nbytes)) / per_vc;
        end
  end

  dut.u_perf_mon.stop();
  dut.u_perf_mon.report(stall ? "isolation stalled" : "isolation free", 1, LINK_PORTS, 1'b1,
                        1'b1);

  foreach (vn_words[v]) begin
    vn_words[v] = 0;
    for (int q = 1; q <= LINK_PORTS; q++) vn_words[v] += port_ctl(q).words_on_vc[v] - on_vc_start[q][v];
  end

  port_ctl(1).starve[0] = 1'b0;
  expect_quiet(stall ? "isolation, stalled phase" : "isolation, free phase", 1000000);
endtask

task automatic test_isolation();
  int unsigned warmup = 10000;
  int unsigned window = 100000;
  int unsigned seed;
  longint free_words[NUM_VCS], stalled_words[NUM_VCS];
  real load = 0.9;
  real change, worst;
  int worst_vn;

  void'($value$plusargs("window=%d", window));
  seed = $urandom;
  perf_routes();
  set_pacing(1'b1);

  isolation_phase(seed, 1'b0, load, warmup, window, free_words);
  isolation_phase(seed, 1'b1, load, warmup, window, stalled_words);

  worst = 0.0;
  worst_vn = -1;
  for (int v = 0; v < NUM_VCS; v++) begin
    change = free_words[v] > 0 ?
             (real'(stalled_words[v]) - real'(free_words[v])) / real'(free_words[v]) : 1.0;
    $display("ISOLATION VN %0d: %0d words free, %0d words with VN 0 stalled at port 1, %0.2f %%%s",
             v, free_words[v], stalled_words[v], 100.0 * change, v == 0 ? " (stalled VN)" : "");
    if (v != 0 && (change < 0.0 ? -change : change) > worst) begin
      worst = change < 0.0 ? -change : change;
      worst_vn = v;
    end
  end
  $display("ISOLATION worst change VN %0d: %0.2f %% over %0d cycles at %0.0f %% load (target below 1 %%)",
           worst_vn, 100.0 * worst, window, 100.0 * load);
  if (stalled_words[0] >= free_words[0])
    sb.error("the stalled VN lost no throughput, so the stall did not take hold");
  if (worst >= 0.01)
    sb.error($sformatf("VN %0d changes by %0.2f %% while VN 0 is stalled, not below 1 %%", worst_vn,
                       100.0 * worst));
endtask

// ============================================================================
// min_packet
// ============================================================================
// Every link port sends packets of one size to the next port on its VCs in
// turn, so no output is shared. A size holds line rate when every input is
// accepted at 99 % of line rate or more.
bit feed_size_on = 1'b0;

task automatic feed_size(input int unsigned nbytes);
  int unsigned vc_next[NUM_PORTS];
  foreach (vc_next[p]) vc_next[p] = 0;
  while (feed_size_on) begin
    for (int p = 1; p <= LINK_PORTS; p++)
      while (port_ctl(p).queued() < 64) begin
        send(p, vc_next[p], new_packet(PERF_LA + 1 + (p % LINK_PORTS), nbytes));
        vc_next[p] = (vc_next[p] + 1) % NUM_VCS;
      end
    repeat (20) @(posedge clk);
  end
endtask

task automatic size_rate(input int unsigned nbytes, input int unsigned window,
                         output real worst, output int worst_port);
  longint slots_start[NUM_PORTS];
  feed_size_on = 1'b1;
  fork
    feed_size(nbytes);
  join_none
  repeat (1000) @(posedge clk);
  for (int p = 1; p <= LINK_PORTS; p++) slots_start[p] = port_ctl(p).slots_sent;
  dut.u_perf_mon.start();
  repeat (window) @(posedge clk);
  dut.u_perf_mon.stop();
  dut.u_perf_mon.report($sformatf("min_packet %0d bytes", nbytes), 1, LINK_PORTS, 1'b0, 1'b0);
  worst = 2.0;
  worst_port = 0;
  for (int p = 1; p <= LINK_PORTS; p++) begin
    real rate;
    rate = real'(port_ctl(p).slots_sent - slots_start[p]) / (real'(window) * SLOTS_PER_CYC);
    if (rate < worst) begin
      worst = rate;
      worst_port = p;
    end
  end
  feed_size_on = 1'b0;
  expect_quiet($sformatf("min_packet %0d bytes", nbytes), 200000);
endtask

task automatic test_min_packet();
  int unsigned first = 16, last = 64, window = 5000;
  int smallest;
  real worst;
  int worst_port;

  void'($value$plusargs("first=%d", first));
  void'($value$plusargs("last=%d", last));
  perf_routes();
  set_pacing(1'b1);

  smallest = -1;
  for (int unsigned nbytes = first; nbytes <= last; nbytes++) begin
    size_rate(nbytes, window, worst, worst_port);
    $display("MIN_PACKET %0d bytes: worst input %0d at %0.2f %% of line rate, %0.2f lookups per cycle needed",
             nbytes, worst_port, 100.0 * worst,
             real'(LINK_PORTS) * SLOTS_PER_CYC / real'(line_slots(nbytes)));
    if (worst >= 0.99) begin
      if (smallest < 0) smallest = nbytes;
    end else begin
      smallest = -1;
    end
  end
  if (smallest < 0) begin
    $display("MIN_PACKET no size from %0d to %0d bytes holds line rate on all eight link ports",
             first, last);
    sb.error($sformatf("line rate not held at %0d bytes, the specification gives 24", last));
  end else begin
    $display("MIN_PACKET smallest size holding line rate on all eight link ports: %0d bytes (specification 24)",
             smallest);
    if (smallest > 24)
      sb.error($sformatf("smallest packet at line rate is %0d bytes, above 24", smallest));
  end
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_perf_test(input string name, output bit handled);
  handled = 1'b1;
  case (name)
    "throughput": test_throughput();
    "isolation":  test_isolation();
    "min_packet": test_min_packet();
    default:      handled = 1'b0;
  endcase
endtask
