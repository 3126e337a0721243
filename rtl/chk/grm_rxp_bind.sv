// ============================================================================
// grm_rxp_bind.sv : attaches grm_rxp_chk to every grm_rxp
// ============================================================================

bind grm_rxp grm_rxp_chk #(
    .PORT      (PORT),
    .CREDIT_W  (CREDIT_W),
    .NUM_COPIES(NUM_COPIES)
) u_rxp_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ibuf_rxp_flush      (ibuf_rxp_flush),
    .rxp_codec_credit    (rxp_codec_credit),
    .rxp_codec_port_ready(rxp_codec_port_ready),
    .rxp_port_up         (rxp_port_up),
    .port_up_copy        (port_up_copy),
    .codec_rxp_link_up   (codec_rxp_link_up),
    .codec_accept        (codec_accept),
    .in_valid_q          (in_valid_q),
    .rxp_ibuf_write      (rxp_ibuf_write),
    .outstanding_q       (outstanding_q),
    .pending_q           (pending_q),
    .write_word          (write_word),
    .close_on_error      (close_on_error),
    .close_on_down       (close_on_down)
);
