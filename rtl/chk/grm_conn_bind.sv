// ============================================================================
// grm_conn_bind.sv : attaches grm_conn_chk to grm_conn
// ============================================================================

bind grm_conn grm_conn_chk #(
    .BLOCK_W            (BLOCK_W),
    .ROUTE_CNT_W        (ROUTE_CNT_W)
) u_conn_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .res_doom           (res_doom),
    .hdr_conn_result    (hdr_conn_result),
    .cfg_conn_commit_cnt(cfg_conn_commit_cnt),
    .commit_now         (commit_now),
    .commit_q           (commit_q),
    .ibuf_conn_flush    (ibuf_conn_flush),
    .port_up            (port_up),
    .xsch_conn_eep_full (xsch_conn_eep_full),
    .xsch_conn_done_s7  (xsch_conn_done_s7),
    .tmo_conn_close     (tmo_conn_close),
    .tmo_conn_abort     (tmo_conn_abort),
    .release_set        (release_set),
    .res_pass           (res_pass),
    .res_take           (res_take),
    .res_redo           (res_redo),
    .pass_set           (pass_set),
    .acc_set            (acc_set),
    .conn_ibuf_relookup (conn_ibuf_relookup),
    .cur_q              (cur_q),
    .req_q              (req_q),
    .owner_q            (owner_q),
    .held_q             (held_q),
    .block_q            (block_q),
    .ibuf_conn_spilling (ibuf_conn_spilling),
    .asking             (asking),
    .grant_s4           (grant_s4),
    .accept             (accept),
    .got                (got),
    .acc_take           (acc_take),
    .want               (want),
    .route_cnt_q        (route_cnt_q)
);
