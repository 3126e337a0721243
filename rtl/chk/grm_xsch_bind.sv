// ============================================================================
// grm_xsch_bind.sv : attaches grm_xsch_chk to grm_xsch
// ============================================================================

bind grm_xsch grm_xsch_chk u_xsch_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .final_q               (final_q),
    .live                  (live),
    .first_d               (first_d),
    .first_q               (first_q),
    .final_d               (final_d),
    .rec_d                 (rec_d),
    .first_hit_d           (first_hit_d),
    .pop_valid             (pop_valid),
    .ibuf_xsch_win         (ibuf_xsch_win),
    .ibuf_xsch_bank_veto   (ibuf_xsch_bank_veto),
    .codec_xsch_credit     (codec_xsch_credit),
    .txp_xsch_credit_return(txp_xsch_credit_return),
    .port_up               (port_up),
    .conn_xsch_conn        (conn_xsch_conn),
    .conn_xsch_next        (conn_xsch_next),
    .tmo_xsch_close        (tmo_xsch_close),
    .tmo_xsch_abort        (tmo_xsch_abort),
    .xsch_ibuf_rd_s6       (xsch_ibuf_rd_s6),
    .xsch_ibuf_commit_s7   (xsch_ibuf_commit_s7),
    .xsch_conn_release_s7  (xsch_conn_release_s7),
    .xsch_conn_done_s7     (xsch_conn_done_s7),
    .xsch_xbar_grant_s7    (xsch_xbar_grant_s7)
);
