// ============================================================================
// grm_tmo_bind.sv : attaches grm_tmo_chk to grm_tmo
// ============================================================================

bind grm_tmo grm_tmo_chk u_tmo_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .xsch_tmo_src_run (xsch_tmo_src_run),
    .xsch_tmo_sink_run(xsch_tmo_sink_run),
    .ibuf_tmo_flush   (ibuf_tmo_flush),
    .src_want         (src_want),
    .sink_want        (sink_want),
    .src_fire         (src_fire),
    .sink_fire        (sink_fire),
    .tmo_xsch_close   (tmo_xsch_close),
    .tmo_conn_close   (tmo_conn_close),
    .tmo_xsch_abort   (tmo_xsch_abort),
    .tmo_conn_abort   (tmo_conn_abort)
);
