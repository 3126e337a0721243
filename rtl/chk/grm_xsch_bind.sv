// ============================================================================
// grm_xsch_bind.sv : attaches grm_xsch_chk to grm_xsch
// ============================================================================

bind grm_xsch grm_xsch_chk u_xsch_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .grant_d               (grant_d),
    .usable                (usable),
    .final_outs            (final_outs),
    .final_dead            (final_dead),
    .conn_xsch_conn        (conn_xsch_conn),
    .ibuf_xsch_win0        (ibuf_xsch_win0),
    .ibuf_xsch_bank_veto   (ibuf_xsch_bank_veto),
    .codec_xsch_credit     (codec_xsch_credit),
    .txp_xsch_credit_return(txp_xsch_credit_return),
    .port_up               (port_up),
    .tmo_xsch_close        (tmo_xsch_close),
    .tmo_xsch_abort        (tmo_xsch_abort),
    .xsch_ibuf_rd_s5       (xsch_ibuf_rd_s5),
    .xsch_conn_release_s5  (xsch_conn_release_s5),
    .xsch_conn_done_s5     (xsch_conn_done_s5),
    .xsch_xbar_grant_s5    (xsch_xbar_grant_s5),
    .xsch_tmo_sink_run     (xsch_tmo_sink_run)
);
