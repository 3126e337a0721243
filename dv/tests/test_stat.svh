// ============================================================================
// test_stat.svh : statistics counter and interrupt tests
// ============================================================================

// Included in grm_tb_top.

import "DPI-C" function void stat_model_reset();
import "DPI-C" function void stat_model_add(int index, int n);
import "DPI-C" function int stat_model_get(int index);
import "DPI-C" function void stat_model_set_route(int la, int ports, int mode);
import "DPI-C" function int stat_model_packet(int port, int vc, int address, int len,
                                              int marker, int framing);

localparam int unsigned STAT_COUNTERS = 460;
localparam int unsigned STAT_RX       = 0;
localparam int unsigned STAT_TX       = 160;
localparam int unsigned STAT_SPILL    = 320;
localparam int unsigned STAT_PORT     = 400;
localparam int unsigned STAT_ROUTING  = 4;
localparam int unsigned STAT_INBAND   = 5;
localparam int unsigned STAT_MARGIN   = 20;

// ============================================================================
// Helpers
// ============================================================================
function automatic string stat_name(int unsigned i);
  string kinds[5] = '{"rx", "rx_eep", "tx", "tx_eep", "spill"};
  string ports[6] = '{"framing", "credit", "ecc_corrected", "ecc_fatal", "routing", "inband"};
  if (i < STAT_PORT) return $sformatf("%s<%0d,%0d>", kinds[i / 80], (i % 80) / 8, i % 8);
  return $sformatf("%s[%0d]", ports[(i - STAT_PORT) % 6], (i - STAT_PORT) / 6);
endfunction

// A good packet, predicted and queued
task automatic stat_send(input int port, input int vc, input int address, input int nbytes,
                         input bit eep = 1'b0);
  grm_packet pkt;
  pkt = new_packet(address, nbytes);
  if (eep) begin
    pkt.end_marker = CTRL_EEP;
    pkt.build_words();
  end
  void'(stat_model_packet(port, vc, address, nbytes, eep ? CTRL_EEP : CTRL_EOP, 0));
  send(port, vc, pkt);
endtask

// A packet with an unknown control value at byte pos of word index. The
// packet ends there with EEP and the rest is discarded.
task automatic stat_send_framing(input int port, input int vc, input int address,
                                 input int nbytes, input int unsigned index,
                                 input int unsigned pos);
  grm_packet pkt;
  pkt = new_packet(address, nbytes);
  pkt.set_byte(index, pos, 1'b1, 8'h07);
  void'(stat_model_packet(port, vc, address, 8 * index + pos, CTRL_EEP, 1));
  send(port, vc, pkt);
endtask

// Every counter against the model
task automatic stat_compare(input string what);
  logic [31:0] data;
  int unsigned wrong;
  longint total;
  wrong = 0;
  total = 0;
  for (int unsigned i = 0; i < STAT_COUNTERS; i++) begin
    apb_read(WIN_COUNTERS + 16'(4 * i), data);
    total += longint'(stat_model_get(i));
    if (data !== 32'(stat_model_get(i))) begin
      wrong++;
      if (wrong <= 12)
        $display("%s: counter %0d %s reads %0d, expected %0d", what, i, stat_name(i), data,
                 stat_model_get(i));
    end
  end
  $display("%s: %0d counters compared, %0d events expected, %0d differ", what, STAT_COUNTERS,
           total, wrong);
  if (wrong != 0) sb.error($sformatf("%s: %0d counter(s) differ from the model", what, wrong));
endtask

task automatic stat_expect_irq(input string what, input bit level);
  repeat (8) @(posedge clk);
  if (irq !== level) sb.error($sformatf("%s: irq %b, expected %b", what, irq, level));
endtask

task automatic stat_read_irq(output logic [31:0] data);
  apb_read(REG_IRQ_STATUS, data);
endtask

// The status bit is set, then masked, enabled and cleared with the pin
task automatic stat_irq_cycle(input string what, input int bit_index);
  logic [31:0] data;
  stat_read_irq(data);
  if (!data[bit_index]) sb.error($sformatf("%s: IRQ_STATUS bit %0d not set", what, bit_index));
  stat_expect_irq({what, ", masked"}, 1'b0);
  apb_write(REG_IRQ_MASK, 1 << bit_index);
  stat_expect_irq({what, ", enabled"}, 1'b1);
  apb_write(REG_IRQ_MASK, 32'h7F & ~(1 << bit_index));
  stat_expect_irq({what, ", other bits enabled"}, |(data[6:0] & ~7'(1 << bit_index)));
  apb_write(REG_IRQ_MASK, 1 << bit_index);
  apb_write(REG_IRQ_STATUS, 1 << bit_index);
  stat_expect_irq({what, ", cleared"}, 1'b0);
  stat_read_irq(data);
  if (data[bit_index]) sb.error($sformatf("%s: IRQ_STATUS bit %0d not cleared", what, bit_index));
  apb_write(REG_IRQ_MASK, 0);
endtask

// Random good and framing-faulty packets to path addresses 1 to 9
task automatic stat_mixed(input int unsigned count, input int avoid = 0);
  for (int unsigned n = 0; n < count; n++) begin
    int p, v, q, nbytes;
    do p = 1 + $urandom_range(NUM_PORTS - 2); while (p == avoid);
    v = $urandom_range(NUM_VCS - 1);
    q = 1 + $urandom_range(NUM_PORTS - 2);
    nbytes = 1 + $urandom_range(60);
    if ($urandom_range(9) == 0 && nbytes > 9)
      stat_send_framing(p, v, q, nbytes, $urandom_range(nbytes / 8 - 1), $urandom_range(7));
    else stat_send(p, v, q, nbytes, $urandom_range(4) == 0);
  end
endtask

// ============================================================================
// stat_counters
// ============================================================================
task automatic test_stat_counters();
  // one-word packets on every port, cycling through every VC
  for (int k = 0; k < 4 * NUM_VCS; k++)
    for (int p = 1; p < NUM_PORTS; p++)
      stat_send(p, k % NUM_VCS, 1 + (p + k) % (NUM_PORTS - 1), 1 + $urandom_range(6));
  expect_quiet("one-word packets");
  stat_compare("one-word packets");

  // mixed lengths, EEP ends and framing errors
  set_pacing(1'b1);
  stat_mixed(600);
  expect_quiet("mixed traffic");
  stat_compare("mixed traffic");
endtask

// ============================================================================
// stat_reads
// ============================================================================
task automatic test_stat_reads();
  grm_packet sent[$];
  logic [31:0] rx_value;
  logic [31:0] tx_value;
  logic [31:0] rx_last;
  logic [31:0] tx_last;
  longint start_cycle;
  longint end_cycle;
  int low;
  int high;
  int reads;

  // one hot VC counting while it is read
  for (int n = 0; n < 800; n++) begin
    grm_packet pkt;
    pkt = new_packet(2, 1 + $urandom_range(6));
    void'(stat_model_packet(1, 3, 2, pkt.bytes.size(), CTRL_EOP, 0));
    sent.push_back(pkt);
    send(1, 3, pkt);
  end
  stat_mixed(200, 1);

  // the first read waits for the clearing walk after reset
  apb_read(WIN_COUNTERS, rx_value);

  rx_last = 0;
  tx_last = 0;
  reads = 0;
  while (port_ctl(1).queued() != 0 || port_ctl(1).busy) begin
    start_cycle = longint'(tb_cycle);
    apb_read(WIN_COUNTERS + 16'(4 * (STAT_RX + 8 * 1 + 3)), rx_value);
    end_cycle = longint'(tb_cycle);
    if (apb.wait_cycles != 4)
      sb.error($sformatf("counter read with %0d wait cycles, expected 4", apb.wait_cycles));

    // every packet ended well before the access is in, none after it
    low = 0;
    high = 0;
    foreach (sent[i]) begin
      if (sent[i].last_cycle >= 0 && sent[i].last_cycle + STAT_MARGIN <= start_cycle) low++;
      if (sent[i].last_cycle >= 0 && sent[i].last_cycle <= end_cycle) high++;
    end
    if (int'(rx_value) < low || int'(rx_value) > high)
      sb.error($sformatf("rx<1,3> read %0d between cycles %0d and %0d, expected %0d to %0d",
                         rx_value, start_cycle, end_cycle, low, high));
    if (rx_value < rx_last) sb.error($sformatf("rx<1,3> went back from %0d to %0d", rx_last,
                                               rx_value));
    rx_last = rx_value;

    apb_read(WIN_COUNTERS + 16'(4 * (STAT_TX + 8 * 2 + 3)), tx_value);
    if (tx_value < tx_last) sb.error($sformatf("tx<2,3> went back from %0d to %0d", tx_last,
                                               tx_value));
    if (tx_value > 32'(stat_model_get(STAT_TX + 8 * 2 + 3)))
      sb.error($sformatf("tx<2,3> read %0d, more than the %0d packets sent there", tx_value,
                         stat_model_get(STAT_TX + 8 * 2 + 3)));
    tx_last = tx_value;
    reads++;
  end
  if (reads < 20) sb.error($sformatf("only %0d reads while counting", reads));
  expect_quiet("hot VC");
  stat_compare("after reads while counting");
endtask

// ============================================================================
// stat_irq
// ============================================================================
task automatic test_stat_irq();
  logic [31:0] data;

  // quiet after reset and after good traffic
  stat_read_irq(data);
  if (data !== 0) sb.error($sformatf("IRQ_STATUS 0x%02h after reset", data));
  apb_write(REG_IRQ_MASK, 32'h7F);
  stat_expect_irq("all enabled, none set", 1'b0);
  apb_write(REG_IRQ_MASK, 0);
  for (int p = 1; p < NUM_PORTS; p++) stat_send(p, p % NUM_VCS, 1 + p % (NUM_PORTS - 1), 20);
  expect_quiet("good traffic");
  stat_read_irq(data);
  if (data !== 0) sb.error($sformatf("IRQ_STATUS 0x%02h after good traffic", data));

  // error source, from a rejected access
  apb_write(16'h0060, 32'h1, 1'b1);
  apb_read(REG_ERROR, data);
  if (data !== (1 << ERR_ADDR_REJECT)) sb.error($sformatf("ERROR 0x%02h after an unmapped write",
                                                          data));
  apb_write(REG_ERROR, 1 << ERR_ADDR_REJECT);
  stat_irq_cycle("error", IRQ_ERROR);

  // a set bit that is cleared while masked stays low
  apb_write(16'h0064, 32'h1, 1'b1);
  apb_write(REG_ERROR, 32'h7F);
  apb_write(REG_IRQ_STATUS, 32'h7F);
  apb_write(REG_IRQ_MASK, 32'h7F);
  stat_expect_irq("all cleared", 1'b0);
  apb_write(REG_IRQ_MASK, 0);
  stat_compare("interrupt test");
endtask

// ============================================================================
// stat_errors
// ============================================================================
task automatic test_stat_errors();
  // an unmapped input VC
  cfg_vn(4, 5, 0, 1'b0);
  cfg_route(60, 0, MODE_SINGLE, 0);
  cfg_route(61, 1 << 3, MODE_SINGLE, 0);
  cfg_commit();
  stat_model_set_route(60, 0, MODE_SINGLE);
  stat_model_set_route(61, 1 << 3, MODE_SINGLE);

  // invalid path addresses, an empty route, the unmapped VC, and good
  // packets after each on the same VC
  for (int p = 1; p < NUM_PORTS; p++) begin
    stat_send(p, 2, 10 + p, 12);
    stat_send(p, 2, 1 + p % (NUM_PORTS - 1), 12);
    stat_send(p, 6, 60, 30);
    stat_send(p, 6, 61, 30);
  end
  stat_send(4, 5, 3, 9);
  stat_send(4, 5, 61, 17);
  expect_quiet("routing errors");
  stat_compare("routing errors");
  stat_irq_cycle("route", IRQ_ROUTE);
  stat_irq_cycle("spill", IRQ_SPILL);

  // the same mixed with good traffic and framing errors
  stat_mixed(300);
  for (int p = 1; p < NUM_PORTS; p++) stat_send(p, $urandom_range(NUM_VCS - 1), 10 + p, 40);
  expect_quiet("mixed with errors");
  stat_compare("mixed with errors");
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_stat_test(input string name, output bit handled);
  handled = 1'b1;
  stat_model_reset();
  case (name)
    "stat_counters": test_stat_counters();
    "stat_reads":    test_stat_reads();
    "stat_irq":      test_stat_irq();
    "stat_errors":   test_stat_errors();
    default:         handled = 1'b0;
  endcase
endtask
