// ============================================================================
// grm_conn_bind.sv : attaches grm_conn_chk to grm_conn
// ============================================================================

bind grm_conn grm_conn_chk u_conn_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .cur_q     (cur_q),
    .req_q     (req_q),
    .owner_q   (owner_q),
    .rsv_q     (rsv_q),
    .rsv_held_q(rsv_held_q),
    .rsv_live  (rsv_live),
    .ovc_req   (ovc_req)
);
