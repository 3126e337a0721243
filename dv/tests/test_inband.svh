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
    model_input_packet(0, out_vc, ib_reply, reply_len, CTRL_EOP);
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

// The entry comes back exactly as it was committed
`define GRM_SCRUB_RESTORE(WHAT, TABLE, OFFSET) \
  begin \
    static logic [$bits(TABLE)-1:0] saved_image; \
    bit restored; \
    saved_image = TABLE; \
    `GRM_SCRUB_UPSET(TABLE, OFFSET) \
    scrub_wait(WHAT); \
    restored = 1'b0; \
    for (int c = 0; c < 2000 && !restored; c++) begin \
      @(posedge clk); \
      restored = TABLE === saved_image; \
    end \
    if (!restored) sb.error($sformatf("%s: live entry not restored", WHAT)); \
    $asserton(0, dut.u_cfg); \
  end

localparam int unsigned SCRUB_WAIT = 60000;

bit scrub_first = 1'b1;

// ERROR.SCRUB, SCRUB_INFO and the error interrupt after one upset
task automatic scrub_wait(input string what);
  logic [31:0] data;
  bit seen;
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
  apb_read(REG_SCRUB_INFO, data);
  if (data == 0) sb.error($sformatf("%s: SCRUB_INFO reads 0 after a scrub error", what));
  if (scrub_first) ib_irq_cycle(what, IRQ_ERROR);
  scrub_first = 1'b0;
  ib_apb_write(REG_ERROR, 1 << ERR_SCRUB);
  apb_write(REG_IRQ_STATUS, 1 << IRQ_ERROR);
  apb_read(REG_ERROR, data);
  if (data[ERR_SCRUB]) sb.error($sformatf("%s: ERROR.SCRUB set again", what));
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

  `GRM_SCRUB_RESTORE("ROUTE[120]", dut.u_cfg.u_tables.live_route,
                     `GRM_ELEMENT_BASE(dut.u_cfg.u_tables.live_route, 120))
  `GRM_SCRUB_RESTORE("VN_MAP[3][2]", dut.u_cfg.u_tables.live_vn,
                     `GRM_ELEMENT_BASE2(dut.u_cfg.u_tables.live_vn, 3, 2))
  `GRM_SCRUB_RESTORE("VN_INV[5][7]", dut.u_cfg.u_tables.live_vn_inv,
                     `GRM_ELEMENT_BASE2(dut.u_cfg.u_tables.live_vn_inv, 5, 7))
  `GRM_SCRUB_RESTORE("TIMEOUT[4]", dut.u_cfg.u_tables.live_timeout,
                     `GRM_ELEMENT_BASE(dut.u_cfg.u_tables.live_timeout, 4) + 19)
  `GRM_SCRUB_RESTORE("PORT_CTRL[6]", dut.u_cfg.u_tables.live_port_ctrl,
                     `GRM_ELEMENT_BASE(dut.u_cfg.u_tables.live_port_ctrl, 6) + 1)
  `GRM_SCRUB_RESTORE("BCAST[10]", dut.u_cfg.u_tables.live_bcast,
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
  scrub_wait("ROUTE[121] written");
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
  scrub_wait("VN_MAP[3][4] written");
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
