// ============================================================================
// grm_conn_bind.sv : attaches grm_conn_chk to grm_conn
// ============================================================================

bind grm_conn grm_conn_chk #(
    .BLOCK_W    (BLOCK_W),
    .ROUTE_CNT_W(ROUTE_CNT_W)
) u_conn_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .res_doom          (res_doom),
    .hdr_conn_result   (hdr_conn_result),
    .cur_q             (cur_q),
    .req_q             (req_q),
    .owner_q           (owner_q),
    .held_q            (held_q),
    .block_q           (block_q),
    .ibuf_conn_spilling(ibuf_conn_spilling),
    .asking            (asking),
    .grant_s4          (grant_s4),
    .accept            (accept),
    .got               (got),
    .acc_take          (acc_take),
    .want              (want),
    .route_cnt_q       (route_cnt_q)
);
