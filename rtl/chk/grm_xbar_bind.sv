// ============================================================================
// grm_xbar_bind.sv : attaches grm_xbar_chk to grm_xbar
// ============================================================================

bind grm_xbar grm_xbar_chk u_grm_xbar_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .xsch_xbar_grant_s7(xsch_xbar_grant_s7),
    .ibuf_xbar_rd_s7   (ibuf_xbar_rd_s7),
    .xbar_txp_slot_s8  (xbar_txp_slot_s8)
);
