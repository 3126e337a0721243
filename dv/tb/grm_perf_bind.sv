// ============================================================================
// grm_perf_bind.sv : attaches grm_perf_mon to grm_top
// ============================================================================

bind grm_top grm_perf_mon u_perf_mon (
  .clk               (clk),
  .rst_n             (rst_n),
  .rx_valid          (rx_valid),
  .conn_xsch_conn    (conn_xsch_conn),
  .conn_xsch_next    (conn_xsch_next),
  .ibuf_xsch_win     (ibuf_xsch_win),
  .xsch_ibuf_rd_s6   (xsch_ibuf_rd_s6),
  .xsch_xbar_grant_s7(xsch_xbar_grant_s7)
);
