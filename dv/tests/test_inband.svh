// ============================================================================
// test_inband.svh : in-band configuration and table scrubbing tests
// ============================================================================

// Included in grm_tb_top.

import "DPI-C" function void ib_model_reset();
import "DPI-C" function int ib_model_write(int address, int value);
import "DPI-C" function int ib_model_read(int address, output int value);
import "DPI-C" function int ib_model_command(input byte unsigned bytes[], int len, int marker);
import "DPI-C" function int ib_model_reply_byte(int index);
import "DPI-C" function int ib_model_error();
import "DPI-C" function string ib_model_message();

localparam int IB_READ  = 1;
localparam int IB_WRITE = 2;

localparam logic [15:0] IB_INBAND_COUNTER = WIN_COUNTERS + 16'(4 * 405);

byte_buf_t ib_buffer;
byte_buf_t ib_reply;

// ============================================================================
// Helpers
// ============================================================================
function automatic logic [15:0] ib_route(int la);
  return WIN_ROUTE + 16'(4 * la);
endfunction

function automatic logic [15:0] ib_vn_map(int port, int vc);
  return WIN_VN_MAP + 16'(4 * (port * NUM_VCS + vc));
endfunction

function automatic logic [15:0] ib_vn_inv(int port, int vn);
  return WIN_VN_INV + 16'(4 * (port * NUM_VNS + vn));
endfunction

function automatic int ib_route_value(int ports, int mode, int del);
  return {6'd0, 10'(del), 2'd0, 2'(mode), 2'd0, 10'(ports)};
endfunction

function automatic void ib_add(ref byte unsigned cmds[$], input int op, input int addr,
                               input int data = 0);
  cmds.push_back(byte'(op));
  cmds.push_back(8'h00);
  cmds.push_back(byte'(addr));
  cmds.push_back(byte'(addr >> 8));
  for (int k = 0; k < 4; k++) cmds.push_back(byte'(data >> (8 * k)));
endfunction

// APB access mirrored in the register image, which decides the rejection
task automatic ib_apb_write(input logic [15:0] addr, input int data);
  int status;
  status = ib_model_write(addr, data);
  apb_write(addr, data, status != 0);
  if (apb.wait_cycles != 0)
    sb.error($sformatf("APB write 0x%04h took %0d wait cycles", addr, apb.wait_cycles));
endtask

task automatic ib_apb_check(input logic [15:0] addr);
  logic [31:0] data;
  int want;
  if (ib_model_read(addr, want) != 0) begin
    sb.error($sformatf("register image cannot predict 0x%04h", addr));
    return;
  end
  apb_read(addr, data);
  if (data !== 32'(want)) sb.error($sformatf("0x%04h reads 0x%08h, expected 0x%08h", addr, data,
                                             want));
endtask

// A command packet from a link port. The engine sees it without its address
// byte. The image executes it and the model then expects the reply, which
// enters port 0 on the VC the command left by. Returns the reply length, or
// -1 when the packet is to be refused.
//
// Commands of different input VCs that meet on one VC of port 0 may be
// executed in either order, so their replies are ordered only with replies
// to the same input VC. The image executes them in the order sent, so
// commands sent together must not read what another of them writes.
task automatic ib_send(input int port, input int vc, input byte unsigned path[$],
                       input byte unsigned cmds[$], output int reply_len,
                       input bit eep = 1'b0);
  grm_packet pkt;
  byte unsigned body[$];
  int out_vc;

  body.push_back(byte'(path.size()));
  foreach (path[i]) body.push_back(path[i]);
  foreach (cmds[i]) body.push_back(cmds[i]);
  foreach (body[i]) ib_buffer[i] = body[i];

  reply_len = ib_model_command(ib_buffer, body.size(), eep ? CTRL_EEP : CTRL_EOP);
  if (reply_len == -2) sb.error($sformatf("test error: %s", ib_model_message()));
  if (reply_len > 0) begin
    out_vc = model_out_vc(port, vc, 0);
    if (out_vc < 0) sb.error($sformatf("<%0d,%0d> has no VC on port 0", port, vc));
    for (int i = 0; i < reply_len; i++) ib_reply[i] = byte'(ib_model_reply_byte(i));
    model_set_order(0, out_vc, 1 + port * NUM_VCS + vc);
    model_input_packet(0, out_vc, ib_reply, reply_len, CTRL_EOP);
    model_set_order(0, out_vc, 0);
  end

  pkt = new();
  pkt.bytes.push_back(8'h00);
  foreach (body[i]) pkt.bytes.push_back(body[i]);
  pkt.end_marker = eep ? CTRL_EEP : CTRL_EOP;
  pkt.build_words();
  send(port, vc, pkt);
endtask

task automatic ib_expect_error(input string what, input int unsigned bits);
  logic [31:0] data;
  apb_read(REG_ERROR, data);
  if (data[6:0] !== 7'(bits)) sb.error($sformatf("%s: ERROR 0x%02h, expected 0x%02h", what, data,
                                                 bits));
endtask

task automatic ib_irq_cycle(input string what, input int bit_index);
  logic [31:0] data;
  apb_read(REG_IRQ_STATUS, data);
  if (!data[bit_index]) sb.error($sformatf("%s: IRQ_STATUS bit %0d not set", what, bit_index));
  repeat (8) @(posedge clk);
  if (irq !== 1'b0) sb.error($sformatf("%s: irq high while masked", what));
  apb_write(REG_IRQ_MASK, 1 << bit_index);
  repeat (8) @(posedge clk);
  if (irq !== 1'b1) sb.error($sformatf("%s: irq low while enabled", what));
  ib_apb_write(REG_ERROR, 32'h7F);
  apb_write(REG_IRQ_STATUS, 1 << bit_index);
  repeat (8) @(posedge clk);
  if (irq !== 1'b0) sb.error($sformatf("%s: irq high after the clear", what));
  apb_write(REG_IRQ_MASK, 0);
endtask

// ============================================================================
// inband_tables
// ============================================================================
task automatic test_inband_tables();
  byte unsigned cmds[$];
  byte unsigned path[$];
  int reply_len;
  logic [15:0] addrs[$];

  // every table written in-band, then read back in the same packet
  addrs = '{WIN_PORT_CTRL + 16'(4 * 4), WIN_TIMEOUT + 16'(8 * 6), WIN_TIMEOUT + 16'(8 * 6 + 4),
            WIN_BCAST + 16'(4 * 9), ib_vn_map(7, 6), ib_vn_map(2, 6), ib_route(77), ib_route(78),
            ib_route(79)};
  ib_add(cmds, IB_WRITE, addrs[0], 32'h0000_6401);
  ib_add(cmds, IB_WRITE, addrs[1], 32'h0001_2345);
  ib_add(cmds, IB_WRITE, addrs[2], 32'h0005_4321);
  ib_add(cmds, IB_WRITE, addrs[3], 32'h02AB_1201);
  ib_add(cmds, IB_WRITE, addrs[4], 32'h0000_0100 | 30);
  ib_add(cmds, IB_WRITE, addrs[5], 32'h0000_0100 | 30);
  ib_add(cmds, IB_WRITE, addrs[6], ib_route_value(1 << 6, MODE_SINGLE, 1 << 6));
  ib_add(cmds, IB_WRITE, addrs[7], ib_route_value(10'h114, MODE_MCAST, 10'h010));
  ib_add(cmds, IB_WRITE, addrs[8], ib_route_value(10'h114, MODE_RSVD, 0));
  foreach (addrs[i]) ib_add(cmds, IB_READ, addrs[i]);
  ib_add(cmds, IB_READ, ib_vn_inv(7, 30));
  ib_add(cmds, IB_READ, ib_vn_inv(7, 6));
  ib_add(cmds, IB_READ, ib_vn_inv(2, 30));
  ib_add(cmds, IB_READ, REG_ID);
  ib_add(cmds, IB_READ, REG_ERROR);
  ib_add(cmds, IB_READ, REG_ERROR_ADDR);
  ib_add(cmds, IB_READ, REG_COMMIT_CNT);
  ib_add(cmds, IB_WRITE, REG_COMMIT, 1);
  ib_add(cmds, IB_READ, REG_COMMIT_CNT);

  // reply to port 5, two more hops left in its path
  path = '{8'd5, 8'h40, 8'h41};
  ib_send(3, 2, path, cmds, reply_len);
  expect_quiet("table writes");
  foreach (addrs[i]) ib_apb_check(addrs[i]);
  ib_apb_check(ib_vn_inv(7, 30));
  ib_apb_check(ib_vn_inv(7, 6));
  ib_apb_check(REG_COMMIT_CNT);
  ib_expect_error("rejected in-band ROUTE write", 1 << ERR_ROUTE_REJECT);
  ib_apb_check(REG_ERROR_ADDR);
  ib_irq_cycle("rejected in-band write", IRQ_ERROR);

  // the committed tables route traffic
  for (int p = 1; p < NUM_PORTS; p++) begin
    send(p, 1, new_packet(77, 5 + 3 * p));
    send(p, 3, new_packet(78, 9 + p));
  end
  for (int n = 0; n < 6; n++) send(7, 6, new_packet(2, 8 + n));
  expect_quiet("traffic on in-band tables");

  // a read reply over a logical reply path that keeps its address
  ib_apb_write(ib_route(90), ib_route_value(1 << 8, MODE_SINGLE, 0));
  ib_apb_write(REG_COMMIT, 1);
  cmds.delete();
  ib_add(cmds, IB_READ, REG_ID);
  ib_add(cmds, IB_READ, REG_MCAST_WAIT);
  ib_add(cmds, IB_READ, ib_vn_map(7, 6));
  ib_add(cmds, IB_READ, ib_route(77));
  ib_add(cmds, IB_READ, ib_route(90));
  ib_add(cmds, IB_READ, WIN_BCAST + 16'(4 * 9));
  path = '{8'd90, 8'h11, 8'h22, 8'h33};
  ib_send(9, 7, path, cmds, reply_len);
  expect_quiet("read reply");

  // the largest packet, 64 words with its end marker
  cmds.delete();
  for (int k = 0; k < 63; k++) ib_add(cmds, IB_READ, ib_route(32 + k));
  path = '{8'd1, 8'd1, 8'd2, 8'd3, 8'd4, 8'd5};
  ib_send(4, 0, path, cmds, reply_len);
  if (reply_len != 510) sb.error($sformatf("64-word packet refused by the image (%0d)", reply_len));
  expect_quiet("64-word packet");
endtask

// ============================================================================
// inband_errors
// ============================================================================
task automatic test_inband_errors();
  byte unsigned cmds[$];
  byte unsigned path[$];
  int reply_len;
  logic [31:0] data;
  int refused;

  refused = 0;
  for (int kind = 0; kind < 4; kind++) begin
    cmds.delete();
    path = '{8'd2};
    ib_add(cmds, IB_WRITE, REG_MCAST_WAIT, 32'h99 + kind);
    case (kind)
      // ended with EEP
      0: ib_send(6, 1, path, cmds, reply_len, 1'b1);
      // 65 words
      1: begin
        path.delete();
        for (int k = 0; k < 63; k++) ib_add(cmds, IB_WRITE, REG_MCAST_WAIT, 32'h99);
        ib_send(6, 1, path, cmds, reply_len);
      end
      // reply path of 17 bytes
      2: begin
        path.delete();
        for (int k = 0; k < 17; k++) path.push_back(8'd2);
        ib_send(6, 1, path, cmds, reply_len);
      end
      // partial command
      3: begin
        cmds.push_back(8'h01);
        cmds.push_back(8'h00);
        cmds.push_back(8'h20);
        ib_send(6, 1, path, cmds, reply_len);
      end
      default: ;
    endcase
    if (reply_len != -1) sb.error($sformatf("case %0d accepted by the image", kind));
    refused++;
    expect_quiet($sformatf("refused packet %0d", kind));
    repeat (1000) @(posedge clk);
    ib_apb_check(REG_MCAST_WAIT);
    ib_expect_error($sformatf("refused packet %0d", kind), 1 << ERR_INBAND);
    apb_read(IB_INBAND_COUNTER, data);
    if (data !== 32'(refused))
      sb.error($sformatf("in-band error counter %0d after %0d refused packets", data, refused));
    if (kind == 0) ib_irq_cycle("refused packet", IRQ_ERROR);
    ib_apb_write(REG_ERROR, 1 << ERR_INBAND);
    apb_write(REG_IRQ_STATUS, 32'h7F);

    // the engine goes on with the next packet
    cmds.delete();
    ib_add(cmds, IB_WRITE, REG_MCAST_WAIT, 32'h40 + kind);
    ib_add(cmds, IB_READ, REG_MCAST_WAIT);
    path = '{8'd3};
    ib_send(6, 1, path, cmds, reply_len);
    expect_quiet($sformatf("good packet after case %0d", kind));
    ib_apb_check(REG_MCAST_WAIT);
  end
endtask

// ============================================================================
// inband_contention
// ============================================================================
task automatic test_inband_contention();
  byte unsigned cmds[$];
  byte unsigned path[$];
  int reply_len;
  logic [31:0] start;
  logic [31:0] data;
  int x_last;
  int y;

  // Commits from both sides in the same cycles all count
  apb_read(REG_COMMIT_CNT, start);
  for (int k = 0; k < 48; k++) ib_add(cmds, IB_WRITE, REG_COMMIT, 1);
  path = '{8'd3};
  ib_send(2, 1, path, cmds, reply_len);
  for (int k = 0; k < 200; k++) ib_apb_write(REG_COMMIT, 1);
  expect_quiet("commits from both sides");
  apb_read(REG_COMMIT_CNT, data);
  if (data[15:0] !== 16'(start + 248))
    sb.error($sformatf("COMMIT_CNT %0d after 248 commits from %0d", data[15:0], start));
  ib_apb_check(REG_COMMIT_CNT);

  // Writes to one entry from both sides all take effect, the in-band one
  // last in a shared cycle
  cmds.delete();
  for (int k = 0; k < 48; k++) begin
    x_last = ib_route_value(1 << (5 + k % 2), MODE_SINGLE, 0);
    ib_add(cmds, IB_WRITE, ib_route(100), x_last);
  end
  y = ib_route_value(1 << 7, MODE_SINGLE, 0);
  ib_send(2, 1, path, cmds, reply_len);
  for (int k = 0; k < 200; k++) ib_apb_write(ib_route(100), y);
  expect_quiet("writes from both sides");
  apb_read(ib_route(100), data);
  if (data !== 32'(x_last) && data !== 32'(y))
    sb.error($sformatf("ROUTE[100] 0x%08h, expected 0x%08h or 0x%08h", data, x_last, y));

  ib_apb_write(ib_route(100), ib_route_value(1 << 3, MODE_SINGLE, 0));
  ib_apb_write(REG_COMMIT, 1);
  for (int p = 1; p < NUM_PORTS; p++) send(p, 4, new_packet(100, 12 + p));
  expect_quiet("after contention");
endtask

// ============================================================================
// Scrubbing
// ============================================================================
// Bit offset of element i of a packed table, from either range direction
`define GRM_ELEMENT_BASE(TABLE, INDEX) \
  (($left(TABLE) >= $right(TABLE) ? (INDEX) - $right(TABLE) : $right(TABLE) - (INDEX)) * \
   $bits(TABLE[$right(TABLE)]))

`define GRM_ELEMENT_BASE2(TABLE, INDEX, INNER) \
  ((($left(TABLE, 1) >= $right(TABLE, 1) ? (INDEX) - $right(TABLE, 1) : \
     $right(TABLE, 1) - (INDEX)) * $size(TABLE, 2) + \
    ($left(TABLE, 2) >= $right(TABLE, 2) ? (INNER) - $right(TABLE, 2) : \
     $right(TABLE, 2) - (INNER))) * $bits(TABLE[$right(TABLE, 1)][$right(TABLE, 2)]))

// One bit of a live entry is inverted for a cycle, as an upset would leave
// it. The whole table is forced, since one element cannot be. The table
// checker flags the bad parity it was written to catch, so it is switched
// off until the entry is repaired.
`define GRM_SCRUB_UPSET(TABLE, OFFSET) \
  begin \
    static logic [$bits(TABLE)-1:0] upset_image; \
    $assertoff(0, dut.u_cfg); \
    upset_image = TABLE; \
    upset_image[OFFSET] = ~upset_image[OFFSET]; \
    @(negedge clk); \
    force TABLE = upset_image; \
    @(negedge clk); \
    release TABLE; \
  end

// Every entry of a live table against the model's live image
`define GRM_SCRUB_COMPARE(WHAT, TABLE, ENTRY) \
  begin \
    int wrong; \
    wrong = 0; \
    if ($bits(TABLE[$low(TABLE)]) != $bits(ENTRY($low(TABLE)))) \
      sb.error($sformatf("%s: live entry of %0d bits, model entry of %0d", WHAT, \
                         $bits(TABLE[$low(TABLE)]), $bits(ENTRY($low(TABLE))))); \
    for (int i = $low(TABLE); i <= $high(TABLE); i++) \
      if (TABLE[i] !== ENTRY(i)) begin \
        wrong++; \
        if (wrong <= 4) \
          sb.error($sformatf("%s: live entry %0d is 0x%0h, model 0x%0h", WHAT, i, TABLE[i], \
                             ENTRY(i))); \
      end \
  end

`define GRM_SCRUB_COMPARE2(WHAT, TABLE, ENTRY) \
  begin \
    int wrong; \
    wrong = 0; \
    if ($bits(TABLE[$low(TABLE, 1)][$low(TABLE, 2)]) != \
        $bits(ENTRY($low(TABLE, 1), $low(TABLE, 2)))) \
      sb.error($sformatf("%s: live entry of %0d bits, model entry of %0d", WHAT, \
                         $bits(TABLE[$low(TABLE, 1)][$low(TABLE, 2)]), \
                         $bits(ENTRY($low(TABLE, 1), $low(TABLE, 2))))); \
    for (int i = $low(TABLE, 1); i <= $high(TABLE, 1); i++) \
      for (int j = $low(TABLE, 2); j <= $high(TABLE, 2); j++) \
        if (TABLE[i][j] !== ENTRY(i, j)) begin \
          wrong++; \
          if (wrong <= 4) \
            sb.error($sformatf("%s: live entry [%0d][%0d] is 0x%0h, model 0x%0h", WHAT, i, j, \
                               TABLE[i][j], ENTRY(i, j))); \
        end \
  end

// The table matches the model before the upset and after the repair
`define GRM_SCRUB_RESTORE(WHAT, ADDR, COMPARE, TABLE, ENTRY, OFFSET) \
  begin \
    `COMPARE({WHAT, " before the upset"}, TABLE, ENTRY) \
    `GRM_SCRUB_UPSET(TABLE, OFFSET) \
    scrub_wait(WHAT, ADDR, 1'b0); \
    `COMPARE({WHAT, " after the repair"}, TABLE, ENTRY) \
    $asserton(0, dut.u_cfg); \
  end

localparam int unsigned SCRUB_WAIT = 60000;

bit scrub_first = 1'b1;

import "DPI-C" function int ib_model_live(int address);
import "DPI-C" function int ib_model_scrub(int address);

// Live entries of the model, each with even parity over its fields
function automatic logic [31:0] scrub_live(logic [15:0] addr);
  int value;
  value = ib_model_live(addr);
  if (value < 0) $fatal(1, "register image holds no live entry at 0x%04h", addr);
  return 32'(value);
endfunction

function automatic route_entry_t scrub_route_entry(int la);
  route_entry_t entry;
  logic [31:0] value;
  value = scrub_live(ib_route(la));
  entry.ports    = value[9:0];
  entry.mode     = route_mode_e'(value[13:12]);
  entry.del_mask = value[25:16];
  entry.parity   = ^{entry.del_mask, entry.mode, entry.ports};
  return entry;
endfunction

function automatic vn_entry_t scrub_vn_entry(int port, int vc);
  vn_entry_t entry;
  logic [31:0] value;
  value = scrub_live(ib_vn_map(port, vc));
  entry.vn     = value[VN_W-1:0];
  entry.valid  = value[8];
  entry.parity = ^{entry.valid, entry.vn};
  return entry;
endfunction

function automatic vn_inv_entry_t scrub_vn_inv_entry(int port, int vn);
  vn_inv_entry_t entry;
  logic [31:0] value;
  value = scrub_live(ib_vn_inv(port, vn));
  entry.vc     = value[VC_W-1:0];
  entry.valid  = value[8];
  entry.parity = ^{entry.valid, entry.vc};
  return entry;
endfunction

function automatic timeout_live_t scrub_timeout_entry(int port);
  timeout_live_t entry;
  logic [31:0] src;
  logic [31:0] sink;
  src  = scrub_live(WIN_TIMEOUT + 16'(8 * port));
  sink = scrub_live(WIN_TIMEOUT + 16'(8 * port + 4));
  entry.limits.src_stall  = src[TIMEOUT_W-1:0];
  entry.limits.sink_stall = sink[TIMEOUT_W-1:0];
  entry.src_parity        = ^entry.limits.src_stall;
  entry.sink_parity       = ^entry.limits.sink_stall;
  return entry;
endfunction

function automatic port_ctrl_live_t scrub_port_ctrl_entry(int port);
  port_ctrl_live_t entry;
  logic [31:0] value;
  value = scrub_live(WIN_PORT_CTRL + 16'(4 * port));
  entry.ctrl.enable      = value[0];
  entry.ctrl.share_limit = value[14:8];
  entry.parity           = ^entry.ctrl;
  return entry;
endfunction

function automatic bcast_live_t scrub_bcast_entry(int chan);
  bcast_live_t entry;
  logic [31:0] value;
  value = scrub_live(WIN_BCAST + 16'(4 * chan));
  entry.chan.enable    = value[0];
  entry.chan.rate      = value[15:8];
  entry.chan.port_mask = value[25:16];
  entry.parity         = ^entry.chan;
  return entry;
endfunction

// ERROR.SCRUB, SCRUB_INFO and the error interrupt after an upset of the
// live entry of one register, repaired as the model decides
task automatic scrub_wait(input string what, input logic [15:0] addr, input bit cleared);
  logic [31:0] data;
  bit seen;
  if (ib_model_scrub(addr) != int'(cleared))
    sb.error($sformatf("%s: the model does not expect the entry %s", what,
                       cleared ? "cleared" : "restored"));
  seen = 1'b0;
  for (int unsigned c = 0; c < SCRUB_WAIT && !seen; c += 64) begin
    repeat (64) @(posedge clk);
    if (c % 1024 == 0) begin
      apb_read(REG_ERROR, data);
      seen = data[ERR_SCRUB];
    end
  end
  if (!seen) begin
    sb.error($sformatf("%s: ERROR.SCRUB not set %0d cycles after the upset", what, SCRUB_WAIT));
    return;
  end
  ib_apb_check(REG_ERROR);
  ib_apb_check(REG_SCRUB_INFO);
  if (scrub_first) ib_irq_cycle(what, IRQ_ERROR);
  scrub_first = 1'b0;
  ib_apb_write(REG_ERROR, 1 << ERR_SCRUB);
  apb_write(REG_IRQ_STATUS, 1 << IRQ_ERROR);
  apb_read(REG_ERROR, data);
  if (data[ERR_SCRUB]) sb.error($sformatf("%s: ERROR.SCRUB set again", what));
  ib_apb_check(REG_SCRUB_INFO);
endtask

task automatic scrub_check_clean();
  logic [31:0] data;
  apb_read(REG_SCRUB_INFO, data);
  if (data !== 0) sb.error($sformatf("SCRUB_INFO 0x%08h before any upset", data));
  apb_read(REG_ERROR, data);
  if (data !== 0) sb.error($sformatf("ERROR 0x%02h before any upset", data));
endtask

// ============================================================================
// scrub_restore
// ============================================================================
task automatic test_scrub_restore();
  ib_apb_write(ib_route(120), ib_route_value(1 << 4, MODE_SINGLE, 0));
  ib_apb_write(WIN_BCAST + 16'(4 * 10), 32'h0155_0301);
  ib_apb_write(WIN_TIMEOUT + 16'(8 * 4), 32'h0008_0000);
  ib_apb_write(REG_COMMIT, 1);
  repeat (2000) @(posedge clk);
  scrub_check_clean();

  `GRM_SCRUB_RESTORE("ROUTE[120]", ib_route(120), GRM_SCRUB_COMPARE,
                     dut.u_cfg.u_tables.live_route, scrub_route_entry,
                     `GRM_ELEMENT_BASE(dut.u_cfg.u_tables.live_route, 120))
  `GRM_SCRUB_RESTORE("VN_MAP[3][2]", ib_vn_map(3, 2), GRM_SCRUB_COMPARE2,
                     dut.u_cfg.u_tables.live_vn, scrub_vn_entry,
                     `GRM_ELEMENT_BASE2(dut.u_cfg.u_tables.live_vn, 3, 2))
  `GRM_SCRUB_RESTORE("VN_INV[5][7]", ib_vn_inv(5, 7), GRM_SCRUB_COMPARE2,
                     dut.u_cfg.u_tables.live_vn_inv, scrub_vn_inv_entry,
                     `GRM_ELEMENT_BASE2(dut.u_cfg.u_tables.live_vn_inv, 5, 7))
  `GRM_SCRUB_RESTORE("TIMEOUT_SRC[4]", WIN_TIMEOUT + 16'(8 * 4), GRM_SCRUB_COMPARE,
                     dut.u_cfg.u_tables.live_timeout, scrub_timeout_entry,
                     `GRM_ELEMENT_BASE(dut.u_cfg.u_tables.live_timeout, 4) + 19)
  `GRM_SCRUB_RESTORE("PORT_CTRL[6]", WIN_PORT_CTRL + 16'(4 * 6), GRM_SCRUB_COMPARE,
                     dut.u_cfg.u_tables.live_port_ctrl, scrub_port_ctrl_entry,
                     `GRM_ELEMENT_BASE(dut.u_cfg.u_tables.live_port_ctrl, 6) + 1)
  `GRM_SCRUB_RESTORE("BCAST[10]", WIN_BCAST + 16'(4 * 10), GRM_SCRUB_COMPARE,
                     dut.u_cfg.u_tables.live_bcast, scrub_bcast_entry,
                     `GRM_ELEMENT_BASE(dut.u_cfg.u_tables.live_bcast, 10) + 5)

  // the restored entries carry traffic
  for (int p = 1; p < NUM_PORTS; p++) begin
    send(p, 2, new_packet(120, 10 + p));
    send(3, 2, new_packet(p, 6 + p));
    send(p, 7, new_packet(5, 20));
  end
  expect_quiet("traffic after restores");
endtask

// ============================================================================
// scrub_invalidate
// ============================================================================
// A packet that the invalidated entry must spill. The model, which keeps the
// old live entry, owes it on one port, and that expectation is dropped once
// the packet has had time to arrive.
task automatic scrub_expect_spill(input string what, input int port, input int vc,
                                  input int address, input int out_port);
  logic [31:0] spill_before;
  logic [31:0] route_before;
  logic [31:0] data;
  longint received;

  apb_read(WIN_COUNTERS + 16'(4 * (320 + 8 * port + vc)), spill_before);
  apb_read(WIN_COUNTERS + 16'(4 * (404 + 6 * port)), route_before);
  received = port_ctl(out_port).packets_received;
  send(port, vc, new_packet(address, 14));
  repeat (3000) @(posedge clk);
  if (port_ctl(out_port).packets_received != received)
    sb.error($sformatf("%s: packet delivered through an invalidated entry", what));
  model_flush_output(out_port);
  apb_read(WIN_COUNTERS + 16'(4 * (320 + 8 * port + vc)), data);
  if (data !== spill_before + 1)
    sb.error($sformatf("%s: spill counter %0d, expected %0d", what, data, spill_before + 1));
  apb_read(WIN_COUNTERS + 16'(4 * (404 + 6 * port)), data);
  if (data !== route_before + 1)
    sb.error($sformatf("%s: routing error counter %0d, expected %0d", what, data,
                       route_before + 1));
endtask

task automatic test_scrub_invalidate();
  ib_apb_write(ib_route(121), ib_route_value(1 << 7, MODE_SINGLE, 0));
  ib_apb_write(REG_COMMIT, 1);
  repeat (2000) @(posedge clk);
  scrub_check_clean();

  // ROUTE with a written, uncommitted shadow entry
  ib_apb_write(ib_route(121), ib_route_value(1 << 8, MODE_SINGLE, 0));
  `GRM_SCRUB_UPSET(dut.u_cfg.u_tables.live_route,
                   `GRM_ELEMENT_BASE(dut.u_cfg.u_tables.live_route, 121))
  scrub_wait("ROUTE[121] written", ib_route(121), 1'b1);
  scrub_expect_spill("ROUTE[121]", 2, 1, 121, 7);

  // the commit brings the written entry in
  ib_apb_write(REG_COMMIT, 1);
  $asserton(0, dut.u_cfg);
  send(2, 1, new_packet(121, 14));
  expect_quiet("ROUTE[121] committed");

  // VN_MAP with a written, uncommitted shadow entry
  ib_apb_write(ib_vn_map(3, 4), 32'h0000_0100 | 40);
  `GRM_SCRUB_UPSET(dut.u_cfg.u_tables.live_vn,
                   `GRM_ELEMENT_BASE2(dut.u_cfg.u_tables.live_vn, 3, 4))
  scrub_wait("VN_MAP[3][4] written", ib_vn_map(3, 4), 1'b1);
  scrub_expect_spill("VN_MAP[3][4]", 3, 4, 5, 5);

  ib_apb_write(ib_vn_map(3, 4), 32'h0000_0100 | 4);
  ib_apb_write(REG_COMMIT, 1);
  $asserton(0, dut.u_cfg);
  send(3, 4, new_packet(5, 14));
  expect_quiet("VN_MAP[3][4] committed");
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_inband_test(input string name, output bit handled);
  handled = 1'b1;
  ib_model_reset();
  case (name)
    "inband_tables":     test_inband_tables();
    "inband_errors":     test_inband_errors();
    "inband_contention": test_inband_contention();
    "scrub_restore":     test_scrub_restore();
    "scrub_invalidate":  test_scrub_invalidate();
    default:             handled = 1'b0;
  endcase
endtask
