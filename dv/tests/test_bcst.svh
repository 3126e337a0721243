// ============================================================================
// test_bcst.svh : broadcast forwarding and time distribution tests
// ============================================================================

// Included in grm_tb_top.

localparam int unsigned BC_ALL_PORTS = (1 << NUM_PORTS) - 1;
localparam int unsigned BC_TAKE_WAIT = 2000;

// ============================================================================
// Model pump
// ============================================================================
// Transfers of a cycle are handed to the model at the falling edge, inputs
// first and in port order, so the model sees the order the rule defines.
bit          bc_manual = 1'b0;
bit          time_strobe_prev = 1'b0;
logic [63:0] time_value_prev = '0;
longint      time_strobes = 0;
longint unsigned time_seen[$];

always @(posedge clk) begin
  if (rst_n) begin
    if (time_strobe === 1'b1) begin
      time_seen.push_back(time_value);
      time_strobes++;
      if (time_strobe_prev) sb.error("time_strobe high for more than one cycle");
    end else if (time_value !== time_value_prev) begin
      sb.error($sformatf("time_value changed to %016h without time_strobe", time_value));
    end
    time_strobe_prev = time_strobe === 1'b1;
    time_value_prev  = time_value;
  end
end

bc_event_t bc_held[$];
bc_event_t bc_held_out[$];

always @(negedge clk) bc_pump();

function automatic void bc_pump();
  bc_event_t ordered[$];

  for (int p = 0; p < NUM_PORTS; p++)
    foreach (arrivals[i]) if (arrivals[i].port == p) ordered.push_back(arrivals[i]);
  arrivals.delete();
  if (!bc_manual)
    foreach (ordered[i])
      void'(bc_model_arrive(ordered[i].port, ordered[i].msg[63:0], int'(ordered[i].msg[79:64]),
                            ordered[i].cycle));
  else
    foreach (ordered[i]) bc_held.push_back(ordered[i]);

  foreach (deliveries[i]) begin
    if (bc_manual) begin
      bc_held_out.push_back(deliveries[i]);
      continue;
    end
    if (bc_model_check_output(deliveries[i].port, deliveries[i].msg[63:0],
                              int'(deliveries[i].msg[79:64])) != 0)
      sb.error($sformatf("broadcast: %s", bc_model_message()));
  end
  deliveries.delete();

  foreach (time_seen[i])
    if (bc_model_check_time(time_seen[i]) != 0) sb.error($sformatf("time: %s", bc_model_message()));
  time_seen.delete();
endfunction

// ============================================================================
// Helpers
// ============================================================================
function automatic int bc_chan_value(bit enable, int rate, int mask);
  return {6'd0, 10'(mask), 8'(rate), 7'd0, enable};
endfunction

task automatic bc_set_chan(input int chan, input bit enable, input int rate, input int mask);
  int value;
  value = bc_chan_value(enable, rate, mask);
  bc_model_set_bcast(chan, value);
  apb_write(WIN_BCAST + 16'(4 * chan), value);
endtask

task automatic bc_commit();
  bc_model_commit();
  cfg_commit();
endtask

task automatic bc_set_quiet(input int quiet);
  bc_model_set_quiet(quiet);
  apb_write(REG_BC_QUIET, quiet);
endtask

task automatic bc_set_time_chan(input int value);
  bc_model_set_time_chan(value);
  apb_write(REG_TIME_CHAN, value);
endtask

task automatic bc_withhold(input int unsigned pct);
  for (int p = 1; p < NUM_PORTS; p++) bc_ctl(p).withhold_pct = pct;
endtask

// Offer a message on a link port and wait until the switch takes it
task automatic bc_send(input int port, input bc_msg_t msg, input longint not_before = 0);
  int unsigned taken_count;
  taken_count = bc_ctl(port).taken.size();
  bc_ctl(port).send(msg, not_before);
  for (int unsigned c = 0; c < BC_TAKE_WAIT; c++) begin
    @(posedge clk);
    if (bc_ctl(port).taken.size() > taken_count) begin
      @(negedge clk);
      return;
    end
  end
  sb.error($sformatf("port %0d: broadcast channel %0d sequence %0d not taken in %0d cycles",
                     port, msg[7:0], msg[15:8], BC_TAKE_WAIT));
endtask

// Send from port 0 through BC_TX0 to BC_TX2
task automatic bc_send_port0(input bc_msg_t msg);
  bc_event_t ev;
  apb_write(REG_BC_TX0, msg[31:0]);
  apb_write(REG_BC_TX1, msg[63:32]);
  apb_write(REG_BC_TX2, {16'd0, msg[79:64]});
  ev.port  = 0;
  ev.msg   = msg;
  ev.cycle = longint'(tb_cycle);
  arrivals.push_back(ev);
endtask

function automatic int bc_pending_total();
  int n;
  n = bc_model_time_pending();
  for (int p = 1; p < NUM_PORTS; p++) n += bc_model_pending(p);
  return n;
endfunction

// Wait until every expected message has arrived, then a little longer
task automatic bc_settle(input string what, input int unsigned timeout = 4000);
  for (int unsigned c = 0; c < timeout; c++) begin
    @(posedge clk);
    if (bc_pending_total() == 0) break;
  end
  repeat (60) @(posedge clk);
  if (bc_pending_total() != 0) begin
    for (int p = 1; p < NUM_PORTS; p++)
      if (bc_model_pending(p) != 0)
        $display("port %0d still owed %0d message(s)", p, bc_model_pending(p));
    sb.error($sformatf("%s: %0d broadcast or time message(s) never delivered", what,
                       bc_pending_total()));
  end
endtask

task automatic bc_check_babble(input string what);
  logic [31:0] data;
  apb_read(REG_BABBLE, data);
  if (data !== 32'(bc_model_babble()))
    sb.error($sformatf("%s: BABBLE 0x%03h, expected 0x%03h", what, data, bc_model_babble()));
endtask

// Broadcast, time and babble interrupt bits against the model
task automatic bc_check_irq(input string what);
  logic [31:0] data;
  int unsigned bits;
  bits = (1 << IRQ_BABBLE) | (1 << IRQ_TIME) | (1 << IRQ_BC_RX);
  apb_read(REG_IRQ_STATUS, data);
  if ((data & bits) !== (bc_model_irq() & bits))
    sb.error($sformatf("%s: IRQ_STATUS 0x%02h, expected bits 0x%02h of 0x%02h", what, data,
                       bc_model_irq() & bits, bits));
endtask

task automatic bc_irq_clear(input int unsigned bits);
  apb_write(REG_IRQ_STATUS, bits);
  bc_model_clear_irq(bits);
endtask

// irq follows status and mask within a few cycles
task automatic bc_expect_irq(input string what, input bit level);
  repeat (8) @(posedge clk);
  if (irq !== level) sb.error($sformatf("%s: irq %b, expected %b", what, irq, level));
endtask

// Raise, mask and clear one interrupt bit that the test has just set
task automatic bc_irq_cycle(input string what, input int bit_index);
  logic [31:0] data;
  apb_read(REG_IRQ_STATUS, data);
  if (!data[bit_index]) sb.error($sformatf("%s: IRQ_STATUS bit %0d not set", what, bit_index));
  bc_expect_irq({what, ", masked"}, 1'b0);
  apb_write(REG_IRQ_MASK, 1 << bit_index);
  bc_expect_irq({what, ", enabled"}, 1'b1);
  apb_write(REG_IRQ_MASK, 0);
  bc_expect_irq({what, ", disabled again"}, 1'b0);
  apb_write(REG_IRQ_MASK, 1 << bit_index);
  bc_irq_clear(1 << bit_index);
  bc_expect_irq({what, ", cleared"}, 1'b0);
  apb_read(REG_IRQ_STATUS, data);
  if (data[bit_index]) sb.error($sformatf("%s: IRQ_STATUS bit %0d not cleared", what, bit_index));
  apb_write(REG_IRQ_MASK, 0);
endtask

task automatic bc_finish(input string what);
  logic [31:0] low;
  logic [31:0] high;
  bc_settle(what);
  bc_check_babble(what);
  bc_check_irq(what);
  apb_read(REG_TIME_LO, low);
  apb_read(REG_TIME_HI, high);
  if ({high, low} !== bc_model_last_time())
    sb.error($sformatf("%s: TIME_HI/TIME_LO %016h, expected %016h", what, {high, low},
                       bc_model_last_time()));
endtask

function automatic longint unsigned bc_payload();
  return {$urandom(), $urandom()} >> 16;
endfunction

// ============================================================================
// bcst_forward
// ============================================================================
task automatic test_bcst_forward();
  int seq[NUM_BC_CHANS];
  int mask[NUM_BC_CHANS];
  int chan;
  int last;

  bc_withhold(30);
  foreach (seq[c]) seq[c] = $urandom_range(255);

  // every port left out once, then all ports, then random sets
  for (int round = 0; round < 3; round++) begin
    for (int c = 0; c < 14; c++) begin
      if (round == 0 && c < NUM_PORTS) mask[c] = BC_ALL_PORTS & ~(1 << c);
      else if (round == 0 && c == NUM_PORTS) mask[c] = BC_ALL_PORTS;
      else mask[c] = $urandom_range(BC_ALL_PORTS);
      bc_set_chan(c, 1'b1, 0, mask[c]);
    end
    bc_set_chan(20, 1'b0, 0, BC_ALL_PORTS);
    bc_commit();

    // each channel from every link port, in the mask or not
    for (int c = 0; c < 14; c++)
      for (int p = 1; p < NUM_PORTS; p++) begin
        seq[c] = (seq[c] + 1) % 256;
        bc_send(p, bc_make(c, seq[c], bc_payload()));
        repeat (20 + $urandom_range(20)) @(posedge clk);
      end

    // disabled channel, channel above 31 and an old sequence
    bc_send(1 + $urandom_range(8), bc_make(20, 1, bc_payload()));
    bc_send(1 + $urandom_range(8), bc_make(32 + $urandom_range(223), 1, bc_payload()));
    chan = $urandom_range(13);
    bc_send(1 + $urandom_range(8), bc_make(chan, (seq[chan] + 256 - 3) % 256, bc_payload()));
    repeat (40) @(posedge clk);
    bc_settle($sformatf("round %0d", round));
  end

  // a late echo 127 behind is a repeat, 128 behind is new
  bc_set_chan(0, 1'b1, 0, BC_ALL_PORTS);
  bc_commit();
  last = (seq[0] + 1) % 256;
  bc_send(1, bc_make(0, last, bc_payload()));
  repeat (40) @(posedge clk);
  bc_send(2, bc_make(0, (last + 256 - 127) % 256, bc_payload()));
  repeat (40) @(posedge clk);
  bc_send(3, bc_make(0, last, bc_payload()));
  repeat (40) @(posedge clk);
  bc_send(4, bc_make(0, (last + 128) % 256, bc_payload()));
  repeat (40) @(posedge clk);
  bc_settle("late echo");

  // a quiet channel forgets its sequence after BC_QUIET x 64 cycles
  bc_set_quiet(4);
  repeat (300) @(posedge clk);
  bc_send(5, bc_make(0, 77, bc_payload()));
  repeat (100) @(posedge clk);
  bc_send(6, bc_make(0, 77, bc_payload()));
  repeat (400) @(posedge clk);
  bc_send(7, bc_make(0, 70, bc_payload()));
  repeat (40) @(posedge clk);
  bc_set_quiet(0);
  repeat (600) @(posedge clk);
  bc_send(8, bc_make(0, 70, bc_payload()));
  bc_settle("quiet");

  // a port that is down gets nothing
  port_ctl(9).link_req = 1'b0;
  bc_model_set_up(9, 0);
  repeat (40) @(posedge clk);
  bc_send(2, bc_make(0, 71, bc_payload()));
  repeat (100) @(posedge clk);
  port_ctl(9).link_req = 1'b1;
  wait_port_up(9);
  bc_model_set_up(9, 1);
  bc_send(3, bc_make(0, 72, bc_payload()));
  bc_finish("bcst_forward");
endtask

// ============================================================================
// bcst_babble
// ============================================================================
task automatic test_bcst_babble();
  longint t;
  bit first_port1;
  int got1;
  int got2;
  bc_msg_t msg;

  bc_withhold(20);
  bc_set_chan(3, 1'b1, 2, BC_ALL_PORTS);
  bc_commit();

  // One message reaching the switch on two ports two cycles apart. The
  // second copy is a repeat and never marks its port babbling.
  msg = bc_make(3, 10, bc_payload());
  t = longint'(tb_cycle) + 10;
  bc_ctl(1).send(msg, t);
  bc_send(2, msg, t + 2);
  repeat (20) @(posedge clk);
  bc_check_babble("same message on two ports");
  bc_settle("same message on two ports");

  // The same in one cycle, in either order
  repeat (300) @(posedge clk);
  bc_settle("before the same-cycle copy");
  bc_manual = 1'b1;
  msg = bc_make(3, 11, bc_payload());
  t = longint'(tb_cycle) + 10;
  bc_ctl(1).send(msg, t);
  bc_send(2, msg, t);
  repeat (200) @(posedge clk);
  bc_manual = 1'b0;
  got1 = 0;
  got2 = 0;
  foreach (bc_held_out[i]) begin
    if (bc_held_out[i].msg !== msg)
      sb.error($sformatf("same cycle: port %0d got %h", bc_held_out[i].port, bc_held_out[i].msg));
    if (bc_held_out[i].port == 1) got1++;
    if (bc_held_out[i].port == 2) got2++;
  end
  if (got1 + got2 != 1 || bc_held_out.size() != NUM_PORTS - 2)
    sb.error($sformatf("same cycle: %0d deliveries, %0d to port 1 and %0d to port 2",
                       bc_held_out.size(), got1, got2));
  first_port1 = got2 == 1;
  if (first_port1) begin
    void'(bc_model_arrive(1, msg[63:0], int'(msg[79:64]), t));
    void'(bc_model_arrive(2, msg[63:0], int'(msg[79:64]), t));
  end else begin
    void'(bc_model_arrive(2, msg[63:0], int'(msg[79:64]), t));
    void'(bc_model_arrive(1, msg[63:0], int'(msg[79:64]), t));
  end
  bc_model_drop_expected();
  bc_held.delete();
  bc_held_out.delete();
  bc_check_babble("same message on two ports in one cycle");

  // A new message inside the rate window marks its port
  repeat (300) @(posedge clk);
  bc_send(3, bc_make(3, 12, bc_payload()));
  repeat (30) @(posedge clk);
  bc_send(4, bc_make(3, 13, bc_payload()));
  repeat (20) @(posedge clk);
  bc_check_babble("babbling port 4");
  if (bc_model_babble() != (1 << 4)) sb.error("model did not mark port 4 babbling");
  bc_irq_cycle("babble", IRQ_BABBLE);

  // a babbling port is ignored until its flag is cleared
  repeat (300) @(posedge clk);
  bc_send(4, bc_make(3, 14, bc_payload()));
  repeat (30) @(posedge clk);
  bc_send(3, bc_make(3, 14, bc_payload()));
  repeat (30) @(posedge clk);
  apb_write(REG_BABBLE, 1 << 4);
  bc_model_clear_babble(1 << 4);
  bc_check_babble("babble cleared");

  // a repeat inside the window leaves the rate state alone
  repeat (300) @(posedge clk);
  bc_send(4, bc_make(3, 15, bc_payload()));
  repeat (30) @(posedge clk);
  bc_send(5, bc_make(3, 15, bc_payload()));
  repeat (110) @(posedge clk);
  bc_send(6, bc_make(3, 16, bc_payload()));
  repeat (20) @(posedge clk);
  bc_check_babble("after the repeat");
  bc_finish("bcst_babble");
endtask

// ============================================================================
// bcst_buffer
// ============================================================================
task automatic test_bcst_buffer();
  logic [31:0] initial_value[460];
  logic [31:0] data;

  bc_withhold(10);
  bc_set_chan(5, 1'b1, 0, BC_ALL_PORTS);
  bc_commit();
  for (int i = 0; i < 460; i++) apb_read(WIN_COUNTERS + 16'(4 * i), initial_value[i]);

  // port 5 stops taking messages, the others go on
  bc_ctl(5).stall = 1'b1;
  bc_model_set_stalled(5, 1);
  repeat (10) @(posedge clk);
  for (int s = 0; s < 5; s++) begin
    bc_send(1 + (s % 3), bc_make(5, 40 + s, bc_payload()));
    repeat (60) @(posedge clk);
  end
  if (bc_ctl(5).received.size() != 0) sb.error("stalled port 5 took a message");
  for (int p = 1; p < NUM_PORTS; p++)
    if (p != 5 && bc_model_pending(p) != 0)
      sb.error($sformatf("port %0d held up by the stalled port 5", p));

  // the two buffered messages follow once port 5 takes again
  bc_ctl(5).stall = 1'b0;
  repeat (100) @(posedge clk);
  bc_model_set_stalled(5, 0);
  bc_settle("stalled port released");
  if (bc_ctl(5).received.size() != 2)
    sb.error($sformatf("port 5 got %0d messages after its stall, expected 2",
                       bc_ctl(5).received.size()));
  bc_send(2, bc_make(5, 50, bc_payload()));
  bc_settle("after the stall");

  // broadcast drops have no counter
  for (int i = 0; i < 460; i++) begin
    apb_read(WIN_COUNTERS + 16'(4 * i), data);
    if (data !== initial_value[i]) sb.error($sformatf("counter %0d moved from %0d to %0d", i, initial_value[i],
                                               data));
  end
  bc_finish("bcst_buffer");
endtask

// ============================================================================
// bcst_port0_time
// ============================================================================
task automatic test_bcst_port0_time();
  logic [31:0] data[3];
  logic [31:0] low;
  logic [31:0] high;
  bc_msg_t msg;
  longint strobes;
  logic [31:0] model_rx_high;

  bc_withhold(20);
  bc_set_chan(7, 1'b1, 0, BC_ALL_PORTS);
  bc_set_chan(8, 1'b1, 0, 10'b0000001111);
  bc_set_chan(9, 1'b1, 0, 10'b1111110000);
  bc_commit();

  // from port 0 to ports 1 to 3, and not to a channel without port 0
  bc_send_port0(bc_make(8, 1, bc_payload()));
  bc_settle("BC_TX");
  bc_send_port0(bc_make(9, 1, bc_payload()));
  bc_settle("BC_TX outside the mask");

  // to port 0, latched in BC_RX with its interrupt
  msg = bc_make(8, 2, bc_payload());
  bc_send(2, msg);
  bc_settle("to port 0");
  for (int k = 0; k < 3; k++) apb_read(REG_BC_RX0 + 16'(4 * k), data[k]);
  if ({data[2][15:0], data[1], data[0]} !== msg)
    sb.error($sformatf("BC_RX %04h%08h%08h, expected %h", data[2][15:0], data[1], data[0], msg));
  model_rx_high = bc_model_rx_high();
  if ({model_rx_high[15:0], bc_model_rx_low()} !== msg) sb.error("model missed BC_RX");
  bc_irq_cycle("bc_rx", IRQ_BC_RX);

  // a message from port 0 is not delivered back to it
  msg = bc_make(8, 3, bc_payload());
  bc_send_port0(msg);
  bc_settle("port 0 to itself");
  for (int k = 0; k < 3; k++) apb_read(REG_BC_RX0 + 16'(4 * k), data[k]);
  if ({data[2][15:0], data[1], data[0]} === msg) sb.error("port 0 received its own message");

  // time on channel 7
  strobes = time_strobes;
  bc_set_time_chan(32'h100 | 7);
  bc_send(4, bc_make(7, 1, {$urandom(), $urandom()}));
  bc_settle("time message");
  if (time_strobes != strobes + 1) sb.error("no time_strobe for the time message");
  bc_irq_cycle("time", IRQ_TIME);
  bc_send(5, bc_make(7, 1, bc_payload()));
  bc_send(6, bc_make(8, 4, bc_payload()));
  bc_send_port0(bc_make(7, 2, {$urandom(), $urandom()}));
  bc_settle("time from port 0");
  if (time_strobes != strobes + 2) sb.error("time_strobe count wrong after a repeat");

  // time distribution off, and another channel
  bc_set_time_chan(7);
  bc_send(3, bc_make(7, 3, bc_payload()));
  bc_set_time_chan(32'h100 | 9);
  bc_send(6, bc_make(9, 1, bc_payload()));
  bc_settle("time channel moved");
  if (time_strobes != strobes + 3) sb.error("time_strobe count wrong after the channel moved");
  apb_read(REG_TIME_LO, low);
  apb_read(REG_TIME_HI, high);
  if ({high, low} !== time_value) sb.error("TIME_HI/TIME_LO differ from time_value");
  bc_finish("bcst_port0_time");
endtask

// ============================================================================
// bcst_commit
// ============================================================================
// Every link port offers back to back, so one message is taken in every
// cycle, also in the cycle in which a COMMIT or a BC_QUIET write completes.
// The completing access is seen on the APB pins and handed to the model,
// which applies it from the next arrival cycle on.
bit     bc_exact_changes = 1'b0;
longint bc_commit_done = -1;
longint bc_quiet_done = -1;

always @(posedge clk) begin
  if (rst_n && bc_exact_changes && apb.psel && apb.penable && apb.pready === 1'b1 && apb.pwrite)
  begin
    if (apb.paddr == REG_COMMIT && apb.pwdata[0]) begin
      bc_commit_done = longint'(tb_cycle);
      bc_model_commit_at(bc_commit_done);
    end
    if (apb.paddr == REG_BC_QUIET) begin
      bc_quiet_done = longint'(tb_cycle);
      bc_model_set_quiet_at(int'(apb.pwdata[15:0]), bc_quiet_done);
    end
  end
end

// Messages taken in a given cycle, over all link ports
function automatic int bc_taken_in(longint cycle);
  int n;
  n = 0;
  for (int p = 1; p < NUM_PORTS; p++) begin
    grm_bc_ctl ctl;
    ctl = bc_ctl(p);
    foreach (ctl.taken[i]) if (ctl.taken[i].cycle == cycle) n++;
  end
  return n;
endfunction

task automatic bc_check_boundary(input string what, input longint done);
  if (done < 0) begin
    sb.error($sformatf("%s: the access was not seen on the APB pins", what));
  end else if (bc_taken_in(done) == 0 || bc_taken_in(done + 1) == 0) begin
    sb.error($sformatf("%s: no message taken in cycle %0d or %0d, around the access", what, done,
                       done + 1));
  end
endtask

task automatic test_bcst_commit();
  localparam int FIRST_CHAN = 12;
  localparam int QUIET_CHAN = 25;
  localparam int PER_PORT = 8;
  bc_msg_t msg;

  bc_withhold(0);
  for (int p = 1; p < NUM_PORTS; p++) bc_set_chan(FIRST_CHAN + p, 1'b1, 0, BC_ALL_PORTS);
  bc_set_chan(QUIET_CHAN, 1'b1, 0, BC_ALL_PORTS);
  bc_commit();
  // The pin monitor starts after the untracked commit has left the bus
  @(negedge clk);
  bc_exact_changes = 1'b1;

  // Channel FIRST_CHAN + p carries port p. The written entries leave port 9
  // out of every channel and disable the channel of port 1.
  for (int p = 1; p < NUM_PORTS; p++)
    bc_set_chan(FIRST_CHAN + p, p != 1, 0, BC_ALL_PORTS & ~(1 << 9));
  for (int k = 0; k < PER_PORT; k++)
    for (int p = 1; p < NUM_PORTS; p++)
      bc_ctl(p).send(bc_make(FIRST_CHAN + p, k + 1, bc_payload()), longint'(tb_cycle) + 4);
  repeat (30) @(posedge clk);
  cfg_commit();
  bc_settle("commit among arrivals");
  bc_check_boundary("COMMIT", bc_commit_done);

  // Copies of one message on every port are repeats while the sequence is
  // remembered, and the first copy after BC_QUIET drops to 4 is forwarded.
  msg = bc_make(QUIET_CHAN, 50, bc_payload());
  bc_send(1, msg);
  bc_settle("quiet channel seeded");
  repeat (300) @(posedge clk);
  for (int k = 0; k < PER_PORT; k++)
    for (int p = 1; p < NUM_PORTS; p++) bc_ctl(p).send(msg, longint'(tb_cycle) + 4);
  repeat (30) @(posedge clk);
  apb_write(REG_BC_QUIET, 4);
  bc_settle("BC_QUIET among arrivals");
  bc_check_boundary("BC_QUIET", bc_quiet_done);

  bc_exact_changes = 1'b0;
  bc_finish("bcst_commit");
endtask

// ============================================================================
// bcst_babble_clear_race
// ============================================================================
// A message on channel 6 is accepted from port 3, and 10 cycles later a new
// message from port 5 arrives in cycle t and babbles. A BABBLE write of 0x3FF
// completes in t+1 in the first phase, where the set and the clear meet in
// one cycle and the bit must stay set, and in t+2 in the second, where it
// must clear. The next message of port 5, past the rate window, is then
// dropped at step 1 or forwarded.
localparam int BC_RACE_CHAN   = 6;
localparam int BC_RACE_RATE   = 4;
localparam int BC_RACE_FIRST  = 3;
localparam int BC_RACE_SECOND = 5;
localparam int BC_RACE_GAP    = 10;

// Completed BABBLE writes go to the model with their cycle
bit     bc_exact_babble = 1'b0;
longint bc_babble_done  = -1;

always @(posedge clk)
  if (rst_n && bc_exact_babble && apb.psel && apb.penable && apb.pready === 1'b1 && apb.pwrite &&
      apb.paddr == REG_BABBLE && apb.pslverr !== 1'b1) begin
    bc_babble_done = longint'(tb_cycle);
    bc_model_clear_babble_at(int'(apb.pwdata[NUM_PORTS-1:0]), bc_babble_done);
  end

// Drop counters of every port against the model
task automatic bc_check_drops(input string what);
  logic [31:0] data;
  for (int p = 0; p < NUM_PORTS; p++) begin
    apb_read(WIN_COUNTERS + 16'(4 * (460 + 2 * p)), data);
    if (data !== 32'(bc_model_drop_count(p)))
      sb.error($sformatf("%s: broadcast drop counter of port %0d reads %0d, expected %0d", what,
                         p, data, bc_model_drop_count(p)));
    apb_read(WIN_COUNTERS + 16'(4 * (461 + 2 * p)), data);
    if (data !== 32'(bc_model_full_count(p)))
      sb.error($sformatf("%s: broadcast full counter of port %0d reads %0d, expected %0d", what,
                         p, data, bc_model_full_count(p)));
  end
endtask

function automatic int bc_received_count(input bc_msg_t msg);
  int n;
  n = 0;
  for (int p = 1; p < NUM_PORTS; p++) begin
    grm_bc_ctl ctl;
    ctl = bc_ctl(p);
    foreach (ctl.received[i]) if (ctl.received[i].msg === msg) n++;
  end
  return n;
endfunction

task automatic bc_clear_race(input int lag, input int seq);
  grm_bc_ctl second;
  bc_msg_t msg;
  longint accepted, arrival;
  int taken, received;
  logic [31:0] data;
  bit stays;
  string what;

  what = $sformatf("bcst_babble_clear_race, clear in t+%0d", lag);
  second = bc_ctl(BC_RACE_SECOND);
  stays = lag == 1;

  // accepted message, then the babbling one
  bc_send(BC_RACE_FIRST, bc_make(BC_RACE_CHAN, seq, bc_payload()));
  accepted = bc_ctl(BC_RACE_FIRST).taken[$].cycle;
  taken = second.taken.size();
  second.send(bc_make(BC_RACE_CHAN, seq + 1, bc_payload()), accepted + BC_RACE_GAP - 2);

  // The transfer is seen at the falling edge of its cycle, where the setup
  // phase of the write still fits into the same cycle.
  arrival = -1;
  for (int c = 0; c < BC_TAKE_WAIT && arrival < 0; c++) begin
    @(negedge clk);
    if (bc_rx_valid[BC_RACE_SECOND] === 1'b1 && bc_rx_ready[BC_RACE_SECOND] === 1'b1)
      arrival = longint'(tb_cycle);
  end
  if (lag > 1) repeat (lag - 1) @(negedge clk);
  bc_babble_done = -1;
  apb_write(REG_BABBLE, 32'h3FF);

  // the pin monitor runs at the same edge as the write's return
  @(negedge clk);
  $display("BC RACE %s: accepted in cycle %0d, babbling message in %0d, write complete in %0d",
           what, accepted, arrival, bc_babble_done);

  // the case as staged
  if (arrival < 0 || second.taken.size() != taken + 1 || second.taken[$].cycle != arrival)
    sb.error($sformatf("%s: babbling message not taken as seen on the pins", what));
  else if (arrival - accepted != BC_RACE_GAP)
    sb.error($sformatf("%s: babbling message %0d cycles after the accepted one, expected %0d",
                       what, arrival - accepted, BC_RACE_GAP));
  if (bc_babble_done != arrival + lag)
    sb.error($sformatf("%s: BABBLE write complete in cycle %0d, expected %0d", what,
                       bc_babble_done, arrival + lag));

  apb_read(REG_BABBLE, data);
  if (data[BC_RACE_SECOND] !== stays)
    sb.error($sformatf("%s: BABBLE[%0d] reads %b, expected %b", what, BC_RACE_SECOND,
                       data[BC_RACE_SECOND], stays));
  bc_check_babble(what);

  // next message of port 5, new and past the rate window
  while (longint'(tb_cycle) < accepted + 64 * BC_RACE_RATE + 40) @(posedge clk);
  msg = bc_make(BC_RACE_CHAN, seq + 2, bc_payload());
  received = bc_received_count(msg);
  bc_send(BC_RACE_SECOND, msg);
  bc_settle(what);
  received = bc_received_count(msg) - received;
  if (received != (stays ? 0 : NUM_PORTS - 2))
    sb.error($sformatf("%s: next message of port %0d reached %0d ports, expected %0d", what,
                       BC_RACE_SECOND, received, stays ? 0 : NUM_PORTS - 2));
  bc_check_babble({what, ", next message"});
  bc_check_drops(what);

  // flag cleared for the next phase, away from any set
  apb_write(REG_BABBLE, 1 << BC_RACE_SECOND);
  bc_check_babble({what, ", cleared"});
  repeat (64 * BC_RACE_RATE + 40) @(posedge clk);
endtask

task automatic test_bcst_babble_clear_race();
  bc_withhold(0);
  bc_set_chan(BC_RACE_CHAN, 1'b1, BC_RACE_RATE, BC_ALL_PORTS);
  bc_commit();
  @(negedge clk);
  bc_exact_babble = 1'b1;
  bc_clear_race(1, 20);
  bc_clear_race(2, 40);
  bc_exact_babble = 1'b0;
  bc_finish("bcst_babble_clear_race");
endtask

// ============================================================================
// bcst_babble_clear_arrival
// ============================================================================
// Port p2 babbles on channel 6 (rate 1) 5 cycles after an accepted message of
// port p. About 80 cycles later a write of 1 << p2 to BABBLE completes in t
// and the next message of p2 arrives in t+d, for d = -1, 0 and +1. The write
// is in force from t+1, so only the message of t+1 is forwarded.
localparam int BC_ARRIVAL_CHAN  = 6;
localparam int BC_ARRIVAL_RATE  = 1;
localparam int BC_ARRIVAL_GAP   = 5;
localparam int BC_ARRIVAL_CLEAR = 80;

task automatic bc_clear_arrival(input int first_port, input int second_port, input int offset,
                                input int seq);
  grm_bc_ctl second;
  bc_msg_t msg;
  longint accepted, babbled, target, arrival;
  int taken, received, dropped;
  string what;

  what = $sformatf("bcst_babble_clear_arrival, arrival in t%s%0d", offset < 0 ? "-" : "+",
                   offset < 0 ? -offset : offset);
  second = bc_ctl(second_port);

  // accepted message, then the babbling one
  bc_send(first_port, bc_make(BC_ARRIVAL_CHAN, seq, bc_payload()));
  accepted = bc_ctl(first_port).taken[$].cycle;
  taken = second.taken.size();
  second.send(bc_make(BC_ARRIVAL_CHAN, seq + 1, bc_payload()), accepted + BC_ARRIVAL_GAP - 2);
  for (int c = 0; c < BC_TAKE_WAIT && second.taken.size() == taken; c++) @(negedge clk);
  babbled = second.taken.size() > taken ? second.taken[$].cycle : -1;
  if (babbled < 0 || babbled - accepted != BC_ARRIVAL_GAP)
    sb.error($sformatf("%s: babbling message taken in cycle %0d, expected %0d", what, babbled,
                       accepted + BC_ARRIVAL_GAP));
  repeat (4) @(posedge clk);
  bc_check_babble({what, ", babbling"});
  if (((bc_model_babble() >> second_port) & 1) == 0)
    sb.error($sformatf("%s: model did not mark port %0d babbling", what, second_port));

  // The message is offered two cycles before its arrival and the write is
  // started at the falling edge of the cycle before it completes.
  target = babbled + BC_ARRIVAL_CLEAR;
  msg = bc_make(BC_ARRIVAL_CHAN, seq + 2, bc_payload());
  received = bc_received_count(msg);
  dropped = bc_model_drop_count(second_port);
  taken = second.taken.size();
  second.send(msg, target + offset - 2);
  do @(negedge clk); while (longint'(tb_cycle) < target - 1);
  if (longint'(tb_cycle) != target - 1)
    sb.error($sformatf("%s: cycle %0d passed before the write could start", what, target - 1));
  bc_babble_done = -1;
  apb_write(REG_BABBLE, 1 << second_port);
  for (int c = 0; c < BC_TAKE_WAIT && (c == 0 || second.taken.size() == taken); c++)
    @(negedge clk);
  arrival = second.taken.size() > taken ? second.taken[$].cycle : -1;
  $display("BC ARRIVAL %s: accepted in cycle %0d, babbling in %0d, write in %0d, next in %0d", what,
           accepted, babbled, bc_babble_done, arrival);

  // the case as staged
  if (bc_babble_done < 0)
    sb.error($sformatf("%s: the BABBLE write was not seen on the pins", what));
  else if (arrival < 0 || arrival - bc_babble_done != offset)
    sb.error($sformatf("%s: next message of port %0d taken in cycle %0d, write complete in %0d, %s",
                       what, second_port, arrival, bc_babble_done,
                       $sformatf("expected %0d cycle(s) apart", offset)));

  // outcome against the model
  bc_settle(what);
  dropped = bc_model_drop_count(second_port) - dropped;
  if (dropped != (offset <= 0 ? 1 : 0))
    sb.error($sformatf("%s: model dropped %0d message(s) of port %0d at step 1, expected %0d",
                       what, dropped, second_port, offset <= 0));
  received = bc_received_count(msg) - received;
  if (received != (dropped != 0 ? 0 : NUM_PORTS - 2))
    sb.error($sformatf("%s: next message of port %0d reached %0d ports, expected %0d", what,
                       second_port, received, dropped != 0 ? 0 : NUM_PORTS - 2));
  bc_check_babble({what, ", next message"});
  bc_check_drops(what);

  // flag cleared again and the rate window left behind
  apb_write(REG_BABBLE, 1 << second_port);
  bc_check_babble({what, ", cleared"});
  repeat (64 * BC_ARRIVAL_RATE + 40) @(posedge clk);
endtask

task automatic test_bcst_babble_clear_arrival();
  int first_port;
  int second_port;

  first_port = 1 + $urandom_range(NUM_PORTS - 2);
  second_port = 1 + (first_port + $urandom_range(NUM_PORTS - 3)) % (NUM_PORTS - 1);
  $display("BC ARRIVAL accepted messages from port %0d, babbling port %0d", first_port,
           second_port);
  bc_withhold(0);
  bc_set_chan(BC_ARRIVAL_CHAN, 1'b1, BC_ARRIVAL_RATE, BC_ALL_PORTS);
  bc_commit();
  @(negedge clk);
  bc_exact_babble = 1'b1;
  bc_clear_arrival(first_port, second_port, -1, 20);
  bc_clear_arrival(first_port, second_port, 0, 40);
  bc_clear_arrival(first_port, second_port, 1, 60);
  bc_exact_babble = 1'b0;
  bc_finish("bcst_babble_clear_arrival");
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_bcst_test(input string name, output bit handled);
  handled = 1'b1;
  bc_model_reset();
  case (name)
    "bcst_forward":              test_bcst_forward();
    "bcst_babble":               test_bcst_babble();
    "bcst_buffer":               test_bcst_buffer();
    "bcst_port0_time":           test_bcst_port0_time();
    "bcst_commit":               test_bcst_commit();
    "bcst_babble_clear_race":    test_bcst_babble_clear_race();
    "bcst_babble_clear_arrival": test_bcst_babble_clear_arrival();
    default:                     handled = 1'b0;
  endcase
endtask
