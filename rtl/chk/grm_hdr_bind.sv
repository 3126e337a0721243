// ============================================================================
// grm_hdr_bind.sv : attaches grm_hdr_chk to grm_hdr
// ============================================================================

bind grm_hdr grm_hdr_chk u_grm_hdr_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .ibuf_hdr_req_valid(ibuf_hdr_req_valid),
    .hdr_ibuf_ack      (hdr_ibuf_ack),
    .hdr_conn_result   (hdr_conn_result)
);
