// ============================================================================
// grm_ibuf_gates.sv : input buffer netlist with sampled ports
// ============================================================================

`timescale 1ns / 10ps

// The cell models switch with no delay, so a testbench that drives and
// samples the ports at the clock edge would race the netlist's flops. Every
// port is therefore delayed by 1 ns, so that the netlist sees the inputs
// of the cycle before and the testbench the outputs settled before the edge,
// as with the RTL.
module grm_ibuf_gates
  import grm_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  rx_write_t                               rxp_ibuf_write,
    input  logic                                    rxp_ibuf_port_up,
    input  logic [SHARE_W-1:0]                      cfg_ibuf_share_limit,
    output logic [NUM_VCS-1:0]                      ibuf_rxp_credit,
    output logic                                    ibuf_rxp_flush,
    output logic                                    ibuf_conn_flush,
    output logic                                    ibuf_tmo_flush,
    output logic [NUM_VCS-1:0]                      ibuf_hdr_req_valid,
    output logic [NUM_VCS-1:0][7:0]                 ibuf_hdr_req_addr_byte,
    input  logic [NUM_VCS-1:0]                      hdr_ibuf_ack,
    input  logic [NUM_VCS-1:0]                      conn_ibuf_relookup,
    input  logic [NUM_VCS-1:0]                      conn_ibuf_waiting,
    input  logic [NUM_VCS-1:0]                      conn_ibuf_spill,
    output logic [NUM_VCS-1:0]                      ibuf_conn_spilling,
    input  logic [NUM_VCS-1:0]                      conn_ibuf_cut,
    input  logic [NUM_VCS-1:0]                      conn_ibuf_connected,
    output win_entry_t [NUM_VCS-1:0][WIN_DEPTH-1:0] ibuf_xsch_win,
    output logic [NUM_VCS-1:0]                      ibuf_xsch_more,
    output logic [NUM_BANKS-1:0]                    ibuf_xsch_bank_veto,
    input  rd_launch_t                              xsch_ibuf_rd_s6,
    input  rd_commit_t                              xsch_ibuf_commit_s7,
    output rd_data_t                                ibuf_xbar_rd_s7,
    input  second_hits_t                            txp_ibuf_second_spill,
    output pkt_seq_state_t                          ibuf_txp_seq,
    output logic                                    ibuf_cfg_integrity_err,
    output port_events_t                            ibuf_stat_events
);

  rx_write_t                               rxp_ibuf_write_d;
  logic                                    rxp_ibuf_port_up_d;
  logic [SHARE_W-1:0]                      cfg_ibuf_share_limit_d;
  logic [NUM_VCS-1:0]                      ibuf_rxp_credit_d;
  logic                                    ibuf_rxp_flush_d;
  logic                                    ibuf_conn_flush_d;
  logic                                    ibuf_tmo_flush_d;
  logic [NUM_VCS-1:0]                      ibuf_hdr_req_valid_d;
  logic [NUM_VCS-1:0][7:0]                 ibuf_hdr_req_addr_byte_d;
  logic [NUM_VCS-1:0]                      hdr_ibuf_ack_d;
  logic [NUM_VCS-1:0]                      conn_ibuf_relookup_d;
  logic [NUM_VCS-1:0]                      conn_ibuf_waiting_d;
  logic [NUM_VCS-1:0]                      conn_ibuf_spill_d;
  logic [NUM_VCS-1:0]                      ibuf_conn_spilling_d;
  logic [NUM_VCS-1:0]                      conn_ibuf_cut_d;
  logic [NUM_VCS-1:0]                      conn_ibuf_connected_d;
  win_entry_t [NUM_VCS-1:0][WIN_DEPTH-1:0] ibuf_xsch_win_d;
  logic [NUM_VCS-1:0]                      ibuf_xsch_more_d;
  logic [NUM_BANKS-1:0]                    ibuf_xsch_bank_veto_d;
  rd_launch_t                              xsch_ibuf_rd_s6_d;
  rd_commit_t                              xsch_ibuf_commit_s7_d;
  rd_data_t                                ibuf_xbar_rd_s7_d;
  second_hits_t                            txp_ibuf_second_spill_d;
  pkt_seq_state_t                          ibuf_txp_seq_d;
  logic                                    ibuf_cfg_integrity_err_d;
  port_events_t                            ibuf_stat_events_d;

  // Inputs
  assign #1 rxp_ibuf_write_d        = rxp_ibuf_write;
  assign #1 rxp_ibuf_port_up_d      = rxp_ibuf_port_up;
  assign #1 cfg_ibuf_share_limit_d  = cfg_ibuf_share_limit;
  assign #1 hdr_ibuf_ack_d          = hdr_ibuf_ack;
  assign #1 conn_ibuf_relookup_d    = conn_ibuf_relookup;
  assign #1 conn_ibuf_waiting_d     = conn_ibuf_waiting;
  assign #1 conn_ibuf_spill_d       = conn_ibuf_spill;
  assign #1 conn_ibuf_cut_d         = conn_ibuf_cut;
  assign #1 conn_ibuf_connected_d   = conn_ibuf_connected;
  assign #1 xsch_ibuf_rd_s6_d       = xsch_ibuf_rd_s6;
  assign #1 xsch_ibuf_commit_s7_d   = xsch_ibuf_commit_s7;
  assign #1 txp_ibuf_second_spill_d = txp_ibuf_second_spill;

  grm_ibuf u_netlist (
      .clk(clk),
      .rst_n(rst_n),
      .rxp_ibuf_write        (rxp_ibuf_write_d),
      .rxp_ibuf_port_up      (rxp_ibuf_port_up_d),
      .cfg_ibuf_share_limit  (cfg_ibuf_share_limit_d),
      .ibuf_rxp_credit       (ibuf_rxp_credit_d),
      .ibuf_rxp_flush        (ibuf_rxp_flush_d),
      .ibuf_conn_flush       (ibuf_conn_flush_d),
      .ibuf_tmo_flush        (ibuf_tmo_flush_d),
      .ibuf_hdr_req_valid    (ibuf_hdr_req_valid_d),
      .ibuf_hdr_req_addr_byte(ibuf_hdr_req_addr_byte_d),
      .hdr_ibuf_ack          (hdr_ibuf_ack_d),
      .conn_ibuf_relookup    (conn_ibuf_relookup_d),
      .conn_ibuf_waiting     (conn_ibuf_waiting_d),
      .conn_ibuf_spill       (conn_ibuf_spill_d),
      .ibuf_conn_spilling    (ibuf_conn_spilling_d),
      .conn_ibuf_cut         (conn_ibuf_cut_d),
      .conn_ibuf_connected   (conn_ibuf_connected_d),
      .ibuf_xsch_win         (ibuf_xsch_win_d),
      .ibuf_xsch_more        (ibuf_xsch_more_d),
      .ibuf_xsch_bank_veto   (ibuf_xsch_bank_veto_d),
      .xsch_ibuf_rd_s6       (xsch_ibuf_rd_s6_d),
      .xsch_ibuf_commit_s7   (xsch_ibuf_commit_s7_d),
      .ibuf_xbar_rd_s7       (ibuf_xbar_rd_s7_d),
      .txp_ibuf_second_spill (txp_ibuf_second_spill_d),
      .ibuf_txp_seq          (ibuf_txp_seq_d),
      .ibuf_cfg_integrity_err(ibuf_cfg_integrity_err_d),
      .ibuf_stat_events      (ibuf_stat_events_d)
  );

  // Outputs
  assign #1 ibuf_rxp_credit        = ibuf_rxp_credit_d;
  assign #1 ibuf_rxp_flush         = ibuf_rxp_flush_d;
  assign #1 ibuf_conn_flush        = ibuf_conn_flush_d;
  assign #1 ibuf_tmo_flush         = ibuf_tmo_flush_d;
  assign #1 ibuf_hdr_req_valid     = ibuf_hdr_req_valid_d;
  assign #1 ibuf_hdr_req_addr_byte = ibuf_hdr_req_addr_byte_d;
  assign #1 ibuf_conn_spilling     = ibuf_conn_spilling_d;
  assign #1 ibuf_xsch_win          = ibuf_xsch_win_d;
  assign #1 ibuf_xsch_more         = ibuf_xsch_more_d;
  assign #1 ibuf_xsch_bank_veto    = ibuf_xsch_bank_veto_d;
  assign #1 ibuf_xbar_rd_s7        = ibuf_xbar_rd_s7_d;
  assign #1 ibuf_txp_seq           = ibuf_txp_seq_d;
  assign #1 ibuf_cfg_integrity_err = ibuf_cfg_integrity_err_d;
  assign #1 ibuf_stat_events       = ibuf_stat_events_d;

endmodule
