// ============================================================================
// test_perf.svh : throughput, isolation, rate and packet-size figures
// ============================================================================

// Included in grm_tb_top.

// ============================================================================
// Helpers
// ============================================================================
localparam int unsigned PERF_LA       = 40;
localparam int unsigned LINK_PORTS    = 8;
localparam real         SLOTS_PER_CYC = real'(PACE_PER_CYCLE) / real'(PACE_PER_SLOT);

int unsigned perf_seed = 1;

function automatic int unsigned line_slots(input int unsigned nbytes);
  return (nbytes + 4) / 4;
endfunction

// Logical address PERF_LA + q reaches port q without deletion
task automatic perf_routes();
  for (int q = 1; q < NUM_PORTS; q++) cfg_route(PERF_LA + q, 1 << q, MODE_SINGLE, 0);
  cfg_commit();
endtask

// ============================================================================
// Open-loop sources
// ============================================================================
// Every link port's source makes packets of 16 to 2,048 bytes to uniform
// link ports on uniform VCs, VC v carrying VN v on every port.
function automatic void perf_uniform(input int unsigned load_pct);
  for (int p = 1; p <= LINK_PORTS; p++) begin
    grm_source src;
    src = port_source(p);
    src.addresses.delete();
    for (int q = 1; q <= LINK_PORTS; q++) src.addresses.push_back(PERF_LA + q);
    src.min_bytes  = 16;
    src.max_bytes  = 2048;
    src.load_pct   = load_pct;
    src.vc_in_turn = 1'b0;
  end
endfunction

// The codec models send whatever has arrived, as far as credits allow
task automatic perf_run(input string label, input int unsigned warmup, input int unsigned window,
                        input bit per_vc);
  grm_source first;
  set_pacing(1'b0);
  for (int p = 1; p <= LINK_PORTS; p++) port_source(p).start(perf_seed, warmup, window);
  first = port_source(1);
  while (tb_cycle < first.window_start) @(posedge clk);
  dut.u_perf_mon.start();
  while (tb_cycle < first.window_end) @(posedge clk);
  dut.u_perf_mon.stop();
  @(posedge clk);
  dut.u_perf_mon.report(label, 1, LINK_PORTS, per_vc, per_vc);
endtask

function automatic string peak_list(input grm_source src);
  string text;
  text = "";
  for (int v = 0; v < NUM_VCS; v++) begin
    if (v != 0) text = {text, ", "};
    text = {text, $sformatf("VC %0d %0d", v, src.peak[v])};
  end
  return text;
endfunction

// Words of each source accepted against the words it made in the window
function automatic real accepted_share(input grm_source src);
  return src.made_window > 0 ? real'(src.sent_window) / real'(src.made_window) : 0.0;
endfunction

// ============================================================================
// throughput
// ============================================================================
// The offered load of an output is the words made for it in the window by
// all sources, and its delivered load the words it sent in the window.
task automatic test_throughput();
  int unsigned warmup = 10000;
  int unsigned window = 200000;
  real offered, delivered, ratio, worst, accepted, worst_input;
  int worst_port, worst_source;

  void'($value$plusargs("window=%d", window));
  void'($value$plusargs("warmup=%d", warmup));
  perf_routes();
  perf_uniform(100);
  perf_run("throughput", warmup, window, 1'b1);

  // Sources
  worst_input = 2.0;
  worst_source = 0;
  for (int p = 1; p <= LINK_PORTS; p++) begin
    grm_source src;
    src = port_source(p);
    accepted = accepted_share(src);
    $display("THROUGHPUT input %0d: %0d words made in the window, %0d accepted, %0.2f %%", p,
             src.made_window, src.sent_window, 100.0 * accepted);
    $display("THROUGHPUT input %0d source queue peak: %s words", p, peak_list(src));
    if (accepted < worst_input) begin
      worst_input = accepted;
      worst_source = p;
    end
  end

  // Outputs
  worst = 2.0;
  worst_port = 0;
  for (int q = 1; q <= LINK_PORTS; q++) begin
    offered = 0.0;
    for (int p = 1; p <= LINK_PORTS; p++) offered += real'(port_source(p).made_to[PERF_LA + q]);
    delivered = real'(port_source(q).received_window);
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
  $display("THROUGHPUT worst input %0d: %0.2f %% of the words made in the window accepted (target 99 %%)",
           worst_source, 100.0 * worst_input);

  expect_quiet("throughput", 2000000);
  if (model_count(COUNT_CREDIT) != 0 || model_count(COUNT_SPILLED) != 0)
    sb.error($sformatf("throughput: %0d credit errors and %0d spilled packets",
                       model_count(COUNT_CREDIT), model_count(COUNT_SPILLED)));
  if (worst < 0.99)
    sb.error($sformatf("output %0d delivers %0.2f %% of its offered load, below 99 %%", worst_port,
                       100.0 * worst));
  if (worst_input < 0.99)
    sb.error($sformatf("input %0d has %0.2f %% of the words made in the window accepted, below 99 %%",
                       worst_source, 100.0 * worst_input));
endtask

// ============================================================================
// isolation
// ============================================================================
// Each phase starts from reset with the same seed, so both make the same
// packets at the same cycles and any change comes from the stall alone.
task automatic isolation_phase(input bit stall, input int unsigned load_pct,
                               input int unsigned warmup, input int unsigned window,
                               output longint vn_words[NUM_VCS],
                               output longint unsigned signatures[NUM_PORTS]);
  string phase;
  string label;
  phase = "free";
  if (stall) phase = "stalled";
  label = {"isolation ", phase};

  tb_reset(8);
  wait_ports_ready();
  perf_routes();
  perf_uniform(load_pct);

  // VN v is carried by VC v on every port
  if (stall) port_ctl(1).starve[0] = 1'b1;
  perf_run(label, warmup, window, 1'b1);

  foreach (vn_words[v]) begin
    vn_words[v] = 0;
    for (int q = 1; q <= LINK_PORTS; q++) vn_words[v] += port_source(q).received_vc[v];
  end
  foreach (signatures[p]) signatures[p] = port_source(p).signature;
  for (int p = 1; p <= LINK_PORTS; p++) begin
    grm_source src;
    src = port_source(p);
    $display("ISOLATION %s input %0d: %0d packets made, %0.2f %% of the words made in the window accepted, source queue peak %s words",
             phase, p, src.packets_made, 100.0 * accepted_share(src), peak_list(src));
  end

  port_ctl(1).starve[0] = 1'b0;
  expect_quiet({label, " phase"}, 2000000);
endtask

// With stall clear neither phase stalls, and every VN must then change by
// exactly 0.
task automatic run_isolation(input bit stall, input int unsigned warmup, input int unsigned window);
  int unsigned load_pct = 100;
  longint free_words[NUM_VCS], stalled_words[NUM_VCS];
  longint unsigned free_sig[NUM_PORTS], stalled_sig[NUM_PORTS];
  real change, worst;
  int worst_vn;
  string second;
  string note;
  string scope;

  void'($value$plusargs("window=%d", window));
  void'($value$plusargs("warmup=%d", warmup));
  void'($value$plusargs("load=%d", load_pct));
  second = "in the second free phase";
  scope  = ", no VN stalled";
  if (stall) begin
    second = "with VN 0 stalled at port 1";
    scope  = "";
  end

  isolation_phase(1'b0, load_pct, warmup, window, free_words, free_sig);
  isolation_phase(stall, load_pct, warmup, window, stalled_words, stalled_sig);

  for (int p = 1; p <= LINK_PORTS; p++)
    if (free_sig[p] != stalled_sig[p])
      sb.error($sformatf("source %0d made different packets in the two phases", p));

  worst = 0.0;
  worst_vn = -1;
  for (int v = 0; v < NUM_VCS; v++) begin
    change = free_words[v] > 0 ?
             (real'(stalled_words[v]) - real'(free_words[v])) / real'(free_words[v]) : 1.0;
    note = "";
    if (stall && v == 0) note = " (stalled VN)";
    $display("ISOLATION VN %0d: %0d words free, %0d words %s, %0.2f %%%s", v, free_words[v],
             stalled_words[v], second, 100.0 * change, note);
    if (!stall && stalled_words[v] != free_words[v])
      sb.error($sformatf("VN %0d delivered %0d words in one free phase and %0d in the other", v,
                         free_words[v], stalled_words[v]));
    if ((v != 0 || !stall) && (change < 0.0 ? -change : change) >= worst) begin
      worst = change < 0.0 ? -change : change;
      worst_vn = v;
    end
  end
  $display("ISOLATION worst change VN %0d: %0.2f %% over %0d cycles at %0d %% load%s (target below 1 %%)",
           worst_vn, 100.0 * worst, window, load_pct, scope);
  if (stall && stalled_words[0] >= free_words[0])
    sb.error("the stalled VN lost no throughput, so the stall did not take hold");
  if (worst >= 0.01)
    sb.error($sformatf("VN %0d changes by %0.2f %% %s, not below 1 %%", worst_vn, 100.0 * worst,
                       second));
endtask

task automatic test_isolation();
  run_isolation(1'b1, 10000, 200000);
endtask

task automatic test_isolation_replay();
  run_isolation(1'b0, 2000, 20000);
endtask

// ============================================================================
// min_packet
// ============================================================================
// Every link port sends packets of one size to the next port on its VCs in
// turn, so no output is shared. A size holds line rate when every source
// has 99 % or more of the words it made in the window accepted.
task automatic size_rate(input int unsigned nbytes, input int unsigned window,
                         output real worst, output int worst_port);
  for (int p = 1; p <= LINK_PORTS; p++) begin
    grm_source src;
    src = port_source(p);
    src.addresses.delete();
    src.addresses.push_back(PERF_LA + 1 + (p % LINK_PORTS));
    src.min_bytes  = nbytes;
    src.max_bytes  = nbytes;
    src.load_pct   = 100;
    src.vc_in_turn = 1'b1;
  end
  perf_run($sformatf("min_packet %0d bytes", nbytes), 1000, window, 1'b0);
  worst = 2.0;
  worst_port = 0;
  for (int p = 1; p <= LINK_PORTS; p++) begin
    real rate;
    rate = accepted_share(port_source(p));
    if (rate < worst) begin
      worst = rate;
      worst_port = p;
    end
  end
  expect_quiet($sformatf("min_packet %0d bytes", nbytes), 200000);
endtask

task automatic test_min_packet();
  int unsigned first = 16, last = 64, window = 5000;
  int smallest;
  real worst;
  int worst_port;

  void'($value$plusargs("first=%d", first));
  void'($value$plusargs("last=%d", last));
  void'($value$plusargs("window=%d", window));
  perf_routes();

  smallest = -1;
  for (int unsigned nbytes = first; nbytes <= last; nbytes++) begin
    size_rate(nbytes, window, worst, worst_port);
    $display("MIN_PACKET %0d bytes: worst input %0d with %0.2f %% of the words made accepted, %0.2f lookups per cycle needed",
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
// rate_one_vc
// ============================================================================
// The window is counted from the first packet queued, and skips the start of
// the backlog, where the first packets leave faster than one VC sustains.
localparam int unsigned RATE_START       = 900;
localparam int unsigned RATE_WINDOW      = 2400;
localparam int unsigned RATE_MIN_PACKETS = 64;
localparam int unsigned RATE_QUEUED      = 4;

// Port 1 VC 0 to port 2, the codec's queue topped up every cycle so that it
// sends whenever it holds a credit. The rate is input words per cycle of the
// packets whose end leaves port 2 in the window, from the first such end to
// the last.
task automatic measure_rate(input int address, input int nbytes, input string label,
                            output real rate, output real line);
  grm_port_ctl     source;
  grm_port_ctl     sink;
  longint unsigned start;
  longint unsigned stop;
  longint          queued;
  longint          dry;
  longint          first_end;
  longint          last_end;
  int              ends;
  int              nwords;
  int              slots;
  bit              counting;
  string           what;

  what   = $sformatf("rate_one_vc %s %0d bytes", label, nbytes);
  nwords = (nbytes + 8) / 8;
  slots  = (nbytes + 4) / 4;
  line   = real'(nwords) * 156.25 / real'(slots) / 96.0;
  if (line > 1.0) line = 1.0;
  rate   = 0.0;

  source = port_ctl(1);
  sink   = port_ctl(2);
  sink.rx_log.delete();
  queued   = 0;
  dry      = 0;
  counting = 1'b0;
  start    = tb_cycle + RATE_START;
  stop     = start + RATE_WINDOW;

  // Closed-loop source
  while (tb_cycle < stop) begin
    while (source.queue[0].size() < RATE_QUEUED) begin
      send(1, 0, new_packet(address, nbytes));
      queued++;
    end
    @(negedge clk);
    if (tb_cycle >= start && tb_cycle < stop) begin
      if (!counting) dut.u_perf_mon.start();
      counting = 1'b1;
      if (!g_codec[1].codec.waiting[0]) dry++;
    end
    @(posedge clk);
  end
  dut.u_perf_mon.stop();

  expect_quiet(what);
  dut.u_perf_mon.report($sformatf("rate %s %0d bytes", label, nbytes), 1, 1, 1'b0, 1'b0);
  if (sink.rx_log.size() != queued) begin
    sb.error($sformatf("%s: %0d of %0d packets logged", what, sink.rx_log.size(), queued));
    return;
  end
  if (dry != 0)
    sb.error($sformatf("%s: port 1 VC 0 had no word to send in %0d cycles of the window", what,
                       dry));

  // Ends in the window
  ends      = 0;
  first_end = 0;
  last_end  = 0;
  foreach (sink.rx_log[i]) begin
    if (sink.rx_log[i].last_cycle < longint'(start) || sink.rx_log[i].last_cycle >= longint'(stop))
      continue;
    if (ends == 0) first_end = sink.rx_log[i].last_cycle;
    last_end = sink.rx_log[i].last_cycle;
    ends++;
  end
  if (ends < RATE_MIN_PACKETS) begin
    sb.error($sformatf("%s: %0d packets ended in the window, fewer than %0d", what, ends,
                       RATE_MIN_PACKETS));
    return;
  end

  rate = real'(nwords) * real'(ends - 1) / real'(last_end - first_end);
  $display("RATE %s %0d bytes (%0d words): %0.3f words per cycle over %0d packets, line rate %0.3f",
           label, nbytes, nwords, rate, ends, line);
endtask

// Every size is measured before any miss is reported, so that the figures
// for one-word, 16-byte and 24-byte packets are always printed. A missed
// line rate fails the test only with +check_target.
task automatic test_rate_one_vc();
  int    sizes[8] = '{7, 8, 15, 16, 23, 24, 31, 63};
  string labels[2] = '{"whole", "deleted"};
  string misses[$];
  real   rate;
  real   line;
  bit    check_target;

  check_target = $test$plusargs("check_target");
  set_pacing(1'b0);
  perf_routes();
  codec_restart(2, 64);
  port_ctl(2).log_rx = 1'b1;
  repeat (50) @(posedge clk);

  foreach (sizes[i])
    foreach (labels[k]) begin
      measure_rate(k == 0 ? PERF_LA + 2 : 2, sizes[i], labels[k], rate, line);
      if (sizes[i] == 7 || sizes[i] == 16 || sizes[i] == 24)
        $display("RATE one VC, back-to-back %s packets of %0d bytes: %0.3f words per cycle, %0.1f %% of line rate %0.3f",
                 labels[k], sizes[i], rate, 100.0 * rate / line, line);
      if (rate < 0.99 * line)
        misses.push_back($sformatf("one VC of %0d-byte packets (%s) sustains %0.3f words per cycle, below line rate %0.3f",
                                   sizes[i], labels[k], rate, line));
    end
  set_pacing(1'b1);

  $display("RATE window of %0d cycles from cycle %0d of each size, %0d sizes below line rate, target %0s",
           RATE_WINDOW, RATE_START, misses.size(), check_target ? "checked" : "not checked");
  if (check_target) begin
    sb.max_errors += misses.size();
    foreach (misses[i]) sb.error(misses[i]);
  end
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_perf_test(input string name, output bit handled);
  handled = 1'b1;
  void'($value$plusargs("seed=%d", perf_seed));
  case (name)
    "throughput":       test_throughput();
    "isolation":        test_isolation();
    "isolation_replay": test_isolation_replay();
    "min_packet":       test_min_packet();
    "rate_one_vc":      test_rate_one_vc();
    default:            handled = 1'b0;
  endcase
endtask
