// ============================================================================
// grm_tb_top.sv : top-level testbench of the switch
// ============================================================================

module grm_tb_top;

  import grm_pkg::*;
  import grm_tb_pkg::*;
  import grm_bc_pkg::*;

  localparam realtime CLK_PERIOD = 10.416ns;

  // ==========================================================================
  // Clock, reset and pins
  // ==========================================================================
  logic clk = 1'b0;
  // rst_n starts high, so that the first reset is a falling edge that the
  // asynchronous resets see
  logic rst_n = 1'b1;

  always #(CLK_PERIOD / 2) clk = ~clk;

  logic [NUM_PORTS-1:1]               rx_valid;
  logic [NUM_PORTS-1:1][VC_W-1:0]     rx_vc;
  logic [NUM_PORTS-1:1][DATA_W-1:0]   rx_data;
  logic [NUM_PORTS-1:1][BYTES_W-1:0]  rx_flag;
  logic [NUM_PORTS-1:1][NUM_VCS-1:0]  rx_credit;
  logic [NUM_PORTS-1:1]               tx_valid;
  logic [NUM_PORTS-1:1][VC_W-1:0]     tx_vc;
  logic [NUM_PORTS-1:1][DATA_W-1:0]   tx_data;
  logic [NUM_PORTS-1:1][BYTES_W-1:0]  tx_flag;
  logic [NUM_PORTS-1:1][NUM_VCS-1:0]  tx_credit;
  logic [NUM_PORTS-1:1]               link_up;
  logic [NUM_PORTS-1:1]               port_ready;
  logic [NUM_PORTS-1:1]               bc_rx_valid;
  logic [NUM_PORTS-1:1][BC_MSG_W-1:0] bc_rx_msg;
  logic [NUM_PORTS-1:1]               bc_rx_ready;
  logic [NUM_PORTS-1:1]               bc_tx_valid;
  logic [NUM_PORTS-1:1][BC_MSG_W-1:0] bc_tx_msg;
  logic [NUM_PORTS-1:1]               bc_tx_ready;
  logic [63:0]                        time_value;
  logic                               time_strobe;
  logic                               irq;

  grm_apb_if apb (.clk(clk));

  assign apb.rst_n = rst_n;

  // ==========================================================================
  // Switch
  // ==========================================================================
  grm_top dut (
    .clk        (clk),
    .rst_n      (rst_n),
    .rx_valid   (rx_valid),
    .rx_vc      (rx_vc),
    .rx_data    (rx_data),
    .rx_flag    (rx_flag),
    .rx_credit  (rx_credit),
    .tx_valid   (tx_valid),
    .tx_vc      (tx_vc),
    .tx_data    (tx_data),
    .tx_flag    (tx_flag),
    .tx_credit  (tx_credit),
    .link_up    (link_up),
    .port_ready (port_ready),
    .bc_rx_valid(bc_rx_valid),
    .bc_rx_msg  (bc_rx_msg),
    .bc_rx_ready(bc_rx_ready),
    .bc_tx_valid(bc_tx_valid),
    .bc_tx_msg  (bc_tx_msg),
    .bc_tx_ready(bc_tx_ready),
    .psel       (apb.psel),
    .penable    (apb.penable),
    .pwrite     (apb.pwrite),
    .paddr      (apb.paddr),
    .pwdata     (apb.pwdata),
    .pstrb      (apb.pstrb),
    .pprot      (apb.pprot),
    .prdata     (apb.prdata),
    .pready     (apb.pready),
    .pslverr    (apb.pslverr),
    .time_value (time_value),
    .time_strobe(time_strobe),
    .irq        (irq)
  );

  // ==========================================================================
  // Codecs, ports 1 and up
  // ==========================================================================
  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_codec
    grm_codec_bfm #(
      .PORT(p)
    ) codec (
      .clk       (clk),
      .rst_n     (rst_n),
      .rx_valid  (rx_valid[p]),
      .rx_vc     (rx_vc[p]),
      .rx_data   (rx_data[p]),
      .rx_flag   (rx_flag[p]),
      .rx_credit (rx_credit[p]),
      .tx_valid  (tx_valid[p]),
      .tx_vc     (tx_vc[p]),
      .tx_data   (tx_data[p]),
      .tx_flag   (tx_flag[p]),
      .tx_credit (tx_credit[p]),
      .link_up   (link_up[p]),
      .port_ready(port_ready[p])
    );
  end

  // ==========================================================================
  // Broadcast models, ports 1 and up
  // ==========================================================================
  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_bc
    grm_bc_bfm #(
      .PORT(p)
    ) bc (
      .clk        (clk),
      .rst_n      (rst_n),
      .link_up    (link_up[p]),
      .port_ready (port_ready[p]),
      .bc_rx_valid(bc_rx_valid[p]),
      .bc_rx_msg  (bc_rx_msg[p]),
      .bc_rx_ready(bc_rx_ready[p]),
      .bc_tx_valid(bc_tx_valid[p]),
      .bc_tx_msg  (bc_tx_msg[p]),
      .bc_tx_ready(bc_tx_ready[p])
    );
  end

  // ==========================================================================
  // Cycle count and watchdog
  // ==========================================================================
  longint unsigned max_cycles = 2_000_000;

  always @(posedge clk) begin
    tb_cycle <= tb_cycle + 1;
    if (tb_cycle >= max_cycles)
      $fatal(1, "watchdog: test still running after %0d cycles", max_cycles);
  end

  // ==========================================================================
  // port_ready falls only in reset, disable or flush
  // ==========================================================================
  // The codec models treat a fall of port_ready as the port going down, and
  // the packet model follows them, so an unexpected fall would otherwise pass
  // unseen. Tests that change PORT_CTRL behind the model clear ready_watch.
  bit ready_watch = 1'b1;
  bit ready_was   [NUM_PORTS];

  always @(posedge clk) begin
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (ready_watch && ready_was[p] && rst_n === 1'b1 && port_ready[p] !== 1'b1 &&
          model_port_enabled(p) != 0 && model_flush_expected(p) == 0 && sb != null)
        sb.error($sformatf("port %0d: port_ready fell with the port enabled and no reset or flush",
                           p));
      ready_was[p] = rst_n === 1'b1 && port_ready[p] === 1'b1;
    end
  end

  // ==========================================================================
  // Common tasks
  // ==========================================================================
  grm_scoreboard sb;

  // rst_n falls and rises away from the clock edge. Everything inside the
  // switch is lost, so the model starts again from its reset tables.
  task automatic tb_reset(input int unsigned cycles);
    #(CLK_PERIOD / 4);
    rst_n = 1'b0;
    model_reset();
    for (int p = 1; p < NUM_PORTS; p++) model_set_link(p, int'(port_ctl(p).link_req));
    repeat (cycles) @(posedge clk);
    #(CLK_PERIOD / 4);
    rst_n = 1'b1;
  endtask

  task automatic wait_ports_ready(input int unsigned timeout = 1000);
    for (int unsigned c = 0; c < timeout; c++) begin
      @(posedge clk);
      if (port_ready === '1) return;
    end
    sb.error($sformatf("port_ready %b not all high %0d cycles after reset", port_ready,
                       timeout));
  endtask

  function automatic bit codecs_idle();
    for (int p = 1; p < NUM_PORTS; p++)
      if (port_ctl(p).queued() != 0 || port_ctl(p).busy) return 1'b0;
    return 1'b1;
  endfunction

  // Wait until the codecs have sent everything and the model owes nothing,
  // then watch a little longer for anything late.
  task automatic wait_quiet(input int unsigned timeout = 20000, input int unsigned tail = 200);
    int unsigned c;
    for (c = 0; c < timeout; c++) begin
      @(posedge clk);
      if (codecs_idle() && model_expect_count() == 0) break;
    end
    repeat (tail) @(posedge clk);
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data,
                           input bit expect_err = 1'b0);
    bit err;
    apb.write(addr, data, 4'hF, err);
    if (err != expect_err)
      sb.error($sformatf("APB write 0x%04h = 0x%08h: PSLVERR %0b, expected %0b", addr, data,
                         err, expect_err));
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data);
    bit err;
    apb.read(addr, data, err);
    if (err) sb.error($sformatf("APB read 0x%04h: PSLVERR", addr));
  endtask

  // Table writes go to the switch and to the model, and the model decides
  // whether the switch must reject them.
  task automatic cfg_vn(input int port, input int vc, input int vn, input bit valid);
    bit ok;
    ok = model_set_vn(port, vc, vn, int'(valid)) != 0;
    apb_write(WIN_VN_MAP + 16'(4 * (port * NUM_VCS + vc)), {23'd0, valid, 2'd0, 6'(vn)}, !ok);
  endtask

  task automatic cfg_route(input int la, input int ports, input route_mode_e mode,
                           input int del_mask);
    bit ok;
    ok = model_set_route(la, ports, int'(mode), del_mask) != 0;
    apb_write(WIN_ROUTE + 16'(4 * la),
              {6'd0, 10'(del_mask), 2'd0, mode, 2'd0, 10'(ports)}, !ok);
  endtask

  task automatic cfg_commit();
    model_commit();
    apb_write(REG_COMMIT, 32'h1);
  endtask

  task automatic send(input int port, input int vc, input grm_packet pkt);
    port_ctl(port).send(vc, pkt);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  `include "test_packets.svh"
  `include "test_regs.svh"
  `include "test_mcast.svh"
  `include "test_perf.svh"
  `include "test_bcst.svh"
  `include "test_stat.svh"
  `include "test_inband.svh"
  `include "test_tmo.svh"
  `include "test_system.svh"
  `include "test_faults.svh"
  `include "test_pipe.svh"
  `include "test_pipe_dv.svh"
  `include "test_ibuf.svh"
  `include "test_fall.svh"
  `include "test_owed.svh"
  `include "test_closed.svh"
  `include "test_second_abort.svh"
  `include "test_close_order.svh"
  `include "test_close_promote.svh"

  initial begin
    string test_name;
    int seed;
    bit handled;

    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no test named (+test=NAME)");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    process::self().srandom(seed);
    sb = scoreboard();
    void'($value$plusargs("max_errors=%d", sb.max_errors));
    $display("TEST %s seed %0d", test_name, seed);

    tb_reset(8);
    wait_ports_ready();

    handled = 1'b0;
    run_packet_test(test_name, handled);
    if (!handled) run_reg_test(test_name, handled);
    if (!handled) run_mcast_test(test_name, handled);
    if (!handled) run_perf_test(test_name, handled);
    if (!handled) run_bcst_test(test_name, handled);
    if (!handled) run_stat_test(test_name, handled);
    if (!handled) run_inband_test(test_name, handled);
    if (!handled) run_tmo_test(test_name, handled);
    if (!handled) run_system_test(test_name, handled);
    if (!handled) run_fault_test(test_name, handled);
    if (!handled) run_pipe_test(test_name, handled);
    if (!handled) run_pipe_dv_test(test_name, handled);
    if (!handled) run_ibuf_test(test_name, handled);
    if (!handled) run_fall_test(test_name, handled);
    if (!handled) run_owed_test(test_name, handled);
    if (!handled) run_closed_test(test_name, handled);
    if (!handled) run_second_test(test_name, handled);
    if (!handled) run_close_order_test(test_name, handled);
    if (!handled) run_close_promote_test(test_name, handled);
    if (!handled) $fatal(1, "unknown test '%s'", test_name);

    wait_quiet();
    sb.final_check();
    if (sb.errors != 0) $fatal(1, "%0d error(s)", sb.errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
