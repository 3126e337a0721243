// ============================================================================
// grm_txp_bind.sv : attaches grm_txp_chk to every grm_txp
// ============================================================================

bind grm_txp grm_txp_chk #(
    .PORT    (PORT),
    .CREDIT_W(CREDIT_W)
) u_grm_txp_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .xbar_txp_slot_s8      (xbar_txp_slot_s8),
    .txp_port_up           (txp_port_up),
    .rxp_txp_ready_next    (rxp_txp_ready_next),
    .codec_txp_link_up     (codec_txp_link_up),
    .codec_txp_credit      (codec_txp_credit),
    .txp_codec_word        (txp_codec_word),
    .txp_xsch_credit_return(txp_xsch_credit_return),
    .txp_ibuf_drop         (txp_ibuf_drop),
    .credit_count          (credit_count),
    .send_onehot           (send_onehot),
    .late_count            (late_count),
    .late_owed             (late_owed),
    .late_pick             (late_pick)
);
