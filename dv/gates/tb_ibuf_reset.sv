// ============================================================================
// tb_ibuf_reset.sv : input buffer netlist leaves reset from X
// ============================================================================

`timescale 1ns / 10ps

module tb_ibuf_reset;
  import grm_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned CHECK_CYCLES = 64;

  logic clk;
  logic rst_n;

  rx_write_t                               rx_write;
  logic                                    port_up;
  logic           [SHARE_W-1:0]            share_limit;
  logic           [NUM_VCS-1:0]            credit;
  logic                                    flush;
  logic                                    conn_flush;
  logic                                    tmo_flush;
  logic           [NUM_VCS-1:0]            req_valid;
  logic           [NUM_VCS-1:0][7:0]       req_addr_byte;
  logic           [NUM_VCS-1:0]            spilling;
  win_entry_t     [NUM_VCS-1:0][WIN_DEPTH-1:0] win;
  logic           [NUM_VCS-1:0]            more;
  logic           [NUM_BANKS-1:0]          veto;
  rd_data_t                                rd_data;
  pkt_seq_state_t                          seq_state;
  logic                                    integrity_err;
  port_events_t                            events;

  // Every register of the netlist and the SRAM models starts at X, and only
  // the reset may make the outputs known
  grm_ibuf dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rxp_ibuf_write        (rx_write),
      .rxp_ibuf_port_up      (port_up),
      .cfg_ibuf_share_limit  (share_limit),
      .ibuf_rxp_credit       (credit),
      .ibuf_rxp_flush        (flush),
      .ibuf_conn_flush       (conn_flush),
      .ibuf_tmo_flush        (tmo_flush),
      .ibuf_hdr_req_valid    (req_valid),
      .ibuf_hdr_req_addr_byte(req_addr_byte),
      .hdr_ibuf_ack          ('0),
      .conn_ibuf_relookup    ('0),
      .conn_ibuf_waiting     ('0),
      .conn_ibuf_spill       ('0),
      .ibuf_conn_spilling    (spilling),
      .conn_ibuf_cut         ('0),
      .conn_ibuf_connected   ('0),
      .ibuf_xsch_win         (win),
      .ibuf_xsch_more        (more),
      .ibuf_xsch_bank_veto   (veto),
      .xsch_ibuf_rd_s6       ('0),
      .xsch_ibuf_commit_s7   ('0),
      .ibuf_xbar_rd_s7       (rd_data),
      .txp_ibuf_second_spill ('0),
      .ibuf_txp_seq          (seq_state),
      .ibuf_cfg_integrity_err(integrity_err),
      .ibuf_stat_events      (events)
  );

  // ==========================================================================
  // Control outputs
  // ==========================================================================
  // Words, address bytes and descriptors may stay X until they are written,
  // so only the bits that qualify them are checked.
  logic [NUM_VCS*WIN_DEPTH-1:0] win_valid;
  logic [15:0]                  event_flags;

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int d = 0; d < WIN_DEPTH; d++) begin
        win_valid[v*WIN_DEPTH+d] = win[v][d].valid;
      end
    end
  end

  assign event_flags = {
    events.rx_packet,
    events.rx_eep,
    events.tx_packet,
    events.tx_eep,
    events.spill,
    events.err_framing,
    events.err_credit,
    events.err_ecc_single,
    events.err_ecc_double,
    events.err_route,
    events.err_inband,
    events.err_integrity,
    rd_data.valid,
    rd_data.ecc_corrected,
    rd_data.ecc_fatal,
    integrity_err
  };

  int unsigned errors;

  task automatic check_known(input string phase, input int unsigned cycle);
    if ($isunknown(credit)) report(phase, cycle, "ibuf_rxp_credit", credit);
    if ($isunknown(flush)) report(phase, cycle, "ibuf_rxp_flush", flush);
    if ($isunknown(conn_flush)) report(phase, cycle, "ibuf_conn_flush", conn_flush);
    if ($isunknown(tmo_flush)) report(phase, cycle, "ibuf_tmo_flush", tmo_flush);
    if ($isunknown(req_valid)) report(phase, cycle, "ibuf_hdr_req_valid", req_valid);
    if ($isunknown(spilling)) report(phase, cycle, "ibuf_conn_spilling", spilling);
    if ($isunknown(win_valid)) report(phase, cycle, "ibuf_xsch_win valid", win_valid);
    if ($isunknown(more)) report(phase, cycle, "ibuf_xsch_more", more);
    if ($isunknown(veto)) report(phase, cycle, "ibuf_xsch_bank_veto", veto);
    if ($isunknown(seq_state)) report(phase, cycle, "ibuf_txp_seq", seq_state);
    if ($isunknown(event_flags)) report(phase, cycle, "event and read flags", event_flags);
  endtask

  task automatic report(input string phase, input int unsigned cycle, input string name,
                        input logic [63:0] value);
    errors++;
    if (errors <= 20) $display("ERROR %s cycle %0d: %s is %b", phase, cycle, name, value);
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  initial begin
    clk = 1'b0;
    forever #5.208 clk = ~clk;
  end

  initial begin
    errors      = 0;
    rst_n       = 1'b0;
    rx_write    = '0;
    port_up     = 1'b0;
    share_limit = '0;

    // Reset is asserted from time 0, and the outputs are checked from the
    // first clock edge on, while reset is held and after it ends
    repeat (RESET_CYCLES) begin
      @(posedge clk);
      #1 check_known("reset", 0);
    end
    @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned c = 1; c <= CHECK_CYCLES; c++) begin
      @(posedge clk);
      #1 check_known("after reset", c);
    end

    if (errors != 0) begin
      $display("TEST FAILED: %0d unknown control outputs", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
