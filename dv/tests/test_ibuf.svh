// ============================================================================
// test_ibuf.svh : input buffer space tests at the top level
// ============================================================================

// Included in grm_tb_top.

localparam int          IBUF_QUOTA    = 16;
localparam int          IBUF_RESERVES = NUM_VCS;
localparam int          IBUF_POOL     = 376;
localparam int unsigned IBUF_WINDOW   = 2000;

// ============================================================================
// Held words per input VC
// ============================================================================
// Largest count of buffered words and outstanding credits of each VC of one
// input since the last ibuf_watch_clear
int          ibuf_watch_port = 1;
int unsigned ibuf_most_held  [NUM_VCS];

always @(posedge clk) begin
  for (int v = 0; v < NUM_VCS; v++) begin
    int unsigned now;
    case (ibuf_watch_port)
      1:       now = int'(dut.g_port[1].u_ibuf.u_space.held_q[v]);
      default: now = int'(dut.g_port[5].u_ibuf.u_space.held_q[v]);
    endcase
    if (now > ibuf_most_held[v]) ibuf_most_held[v] = now;
  end
end

function automatic void ibuf_watch_clear(input int port);
  ibuf_watch_port = port;
  foreach (ibuf_most_held[v]) ibuf_most_held[v] = 0;
endfunction

task automatic ibuf_timers_off();
  for (int p = 1; p < NUM_PORTS; p++) begin
    apb_write(WIN_TIMEOUT + 16'(8 * p), 0);
    apb_write(WIN_TIMEOUT + 16'(8 * p + 4), 0);
  end
  cfg_commit();
endtask

// ============================================================================
// pool_wait
// ============================================================================
// Six VCs of input 1 wait for output VCs that input 2 holds without credit,
// while VCs 6 and 7 of input 1 flow to another output. The waiting VCs are
// credited to their quota and no further, the flowing ones take the pool,
// and the input is still accepted at line rate.
task automatic test_pool_wait();
  localparam int IN = 1;
  localparam int HOLDER = 2;
  localparam int HELD = 3;
  localparam int FREE = 4;
  localparam int WAITING = 6;
  grm_port_ctl held_ctl = port_ctl(HELD);
  longint slots_start;
  real    accepted;

  ibuf_timers_off();
  set_pacing(1'b1);

  // Input 2 takes VCs 0 to 5 of output 3, whose codec gives them no credit
  for (int v = 0; v < WAITING; v++) held_ctl.starve[v] = 1'b1;
  codec_restart(HELD, 32);
  for (int v = 0; v < WAITING; v++) send(HOLDER, v, new_packet(HELD, 400));
  repeat (200) @(posedge clk);

  for (int v = 0; v < WAITING; v++) send(IN, v, new_packet(HELD, 1000));
  for (int i = 0; i < 60; i++)
    for (int v = WAITING; v < NUM_VCS; v++) send(IN, v, new_packet(FREE, 256));
  repeat (300) @(posedge clk);

  ibuf_watch_clear(IN);
  slots_start = port_ctl(IN).slots_sent;
  repeat (IBUF_WINDOW) @(posedge clk);
  accepted = real'(port_ctl(IN).slots_sent - slots_start) / (real'(IBUF_WINDOW) * SLOTS_PER_CYC);
  $display("POOL_WAIT input %0d accepted at %0.2f %% of line rate", IN, 100.0 * accepted);
  for (int v = 0; v < NUM_VCS; v++)
    $display("POOL_WAIT VC %0d held at most %0d words and credits", v, ibuf_most_held[v]);

  for (int v = 0; v < WAITING; v++)
    if (ibuf_most_held[v] > IBUF_QUOTA)
      sb.error($sformatf("waiting VC %0d held %0d words and credits, above its quota", v,
                         ibuf_most_held[v]));
  if (ibuf_most_held[WAITING] <= IBUF_QUOTA && ibuf_most_held[WAITING+1] <= IBUF_QUOTA)
    sb.error("flowing VCs were never credited from the pool");
  if (accepted < 0.99)
    sb.error($sformatf("input with waiting VCs accepted at %0.2f %% of line rate",
                       100.0 * accepted));

  // Once connected, the waiting VCs take the pool as well
  ibuf_watch_clear(IN);
  for (int v = 0; v < WAITING; v++) held_ctl.starve[v] = 1'b0;
  expect_quiet("pool_wait", 100000);
  begin
    bit pooled;
    pooled = 1'b0;
    for (int v = 0; v < WAITING; v++) if (ibuf_most_held[v] > IBUF_QUOTA) pooled = 1'b1;
    if (!pooled) sb.error("no waiting VC was credited from the pool once connected");
  end
endtask

// ============================================================================
// full_drain
// ============================================================================
// Every VC of input 5 owns an output VC of port 6, whose codec gives no
// credit, until every credit of the input has landed and the buffer is full
// but for its reserve words. The sink then opens slowly and the buffer must
// drain. A second round starts with a slow sink, so reads and writes meet
// near full in both banks.
task automatic test_full_drain();
  localparam int IN = 5;
  localparam int OUT = 6;
  grm_port_ctl out_ctl = port_ctl(OUT);
  int unsigned free;
  int unsigned credits;

  ibuf_timers_off();
  set_pacing(1'b0);

  for (int v = 0; v < NUM_VCS; v++) out_ctl.starve[v] = 1'b1;
  codec_restart(OUT, 32);
  for (int i = 0; i < 3; i++)
    for (int v = 0; v < NUM_VCS; v++) send(IN, v, new_packet(OUT, 600 + 8 * v));

  for (int c = 0; c < 5000; c++) begin
    @(posedge clk);
    free = int'(dut.g_port[IN].u_ibuf.free_words);
    credits = 0;
    for (int v = 0; v < NUM_VCS; v++) credits += g_codec[IN].codec.held[v];
    if (free == IBUF_RESERVES && credits == 0) break;
  end
  $display("FULL_DRAIN %0d words free and %0d credits at the codec", free, credits);
  if (free != IBUF_RESERVES || credits != 0)
    sb.error($sformatf("buffer not full with every credit landed: %0d free, %0d credits", free,
                       credits));
  if (dut.g_port[IN].u_ibuf.ibuf_xsch_bank_veto != '0)
    sb.error("bank veto raised with no word waiting");

  out_ctl.drain_pct = 40;
  for (int v = 0; v < NUM_VCS; v++) out_ctl.starve[v] = 1'b0;
  expect_quiet("full_drain, starved sink", 100000);

  // Slow sink from the start, and a second input on the same output VCs
  out_ctl.withhold_pct = 90;
  for (int i = 0; i < 3; i++)
    for (int v = 0; v < NUM_VCS; v++) begin
      send(IN, v, new_packet(OUT, 600 + 8 * v));
      send(IN + 2, v, new_packet(OUT, 200));
    end
  repeat (3000) @(posedge clk);
  out_ctl.withhold_pct = 0;
  expect_quiet("full_drain, slow sink", 200000);
  out_ctl.drain_pct = 100;
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_ibuf_test(input string name, output bit handled);
  handled = 1'b1;
  case (name)
    "pool_wait":  test_pool_wait();
    "full_drain": test_full_drain();
    default:      handled = 1'b0;
  endcase
endtask
